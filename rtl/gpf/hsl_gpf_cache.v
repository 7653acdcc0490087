// Direct-mapped arc cache of topology half words (vertex entries, edges, bubbles, paths).
module hsl_gpf_cache #(
    parameter integer LINES = 64
) (
    clk,
    rst_n,
    invalidate,
    req_valid,
    req_ready,
    req_addr,
    resp_valid,
    resp_data,
    glb_req,
    glb_addr,
    glb_gnt,
    glb_rvalid,
    glb_rdata
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire invalidate;
  input wire req_valid;
  output wire req_ready;
  input wire [HSL_GLB_ADDR_W-1:0] req_addr;
  output wire resp_valid;
  output wire [HSL_DATA_W-1:0] resp_data;
  output wire glb_req;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  localparam integer INDEX_W = $clog2(LINES);
  localparam integer TAG_W = 16 - INDEX_W;

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOKUP = 3'd1;
  localparam [2:0] ST_FILL = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_REREAD = 3'd4;

  reg  [        2:0] state_q;
  reg  [       15:0] addr_q;
  reg  [  LINES-1:0] line_valid_q;
  reg  [  TAG_W-1:0] line_tag_q   [0:LINES-1];
  reg                fill_stale_q;

  wire [INDEX_W-1:0] req_index;
  wire [INDEX_W-1:0] index;
  wire [  TAG_W-1:0] tag;
  wire               hit;
  wire               accept;
  wire               fill_done;
  wire [      255:0] ram_rdata;

  // LOOKUP
  // The tag and valid bit of a line are taken when a request is accepted,
  // and again after a fill, so the hit compare is not behind the wide line
  // select.
  reg                look_valid_q;
  reg  [  TAG_W-1:0] look_tag_q;

  assign req_index = req_addr[INDEX_W-1:0];
  assign index     = addr_q[INDEX_W-1:0];
  assign tag       = addr_q[15:INDEX_W];
  assign hit       = look_valid_q && (look_tag_q == tag) && !invalidate;
  assign accept    = req_valid && (state_q == ST_IDLE);
  assign fill_done = (state_q == ST_WAIT) && glb_rvalid;

  // DATA ARRAY
  hsl_ram_1p #(
      .WIDTH (256),
      .DEPTH (LINES),
      .ADDR_W(INDEX_W)
  ) u_data (
      .clk  (clk),
      .en   (accept || fill_done || (state_q == ST_REREAD)),
      .we   (fill_done),
      .addr ((state_q == ST_IDLE) ? req_index : index),
      .wdata(glb_rdata),
      .rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
    end else if (accept) begin
      look_valid_q <= line_valid_q[req_index] && !invalidate;
    end else if (state_q == ST_REREAD) begin
      look_valid_q <= line_valid_q[index] && !invalidate;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      look_tag_q <= line_tag_q[req_index];
    end else if (state_q == ST_REREAD) begin
      look_tag_q <= line_tag_q[index];
    end
  end

  // TAGS
  // A swap during a fill leaves the filled line invalid, because its data
  // came from the half that was just retired.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= {LINES{1'b0}};
      fill_stale_q <= 1'b0;
    end else begin
      if (invalidate) begin
        line_valid_q <= {LINES{1'b0}};
      end else if (fill_done && !fill_stale_q) begin
        line_valid_q[index] <= 1'b1;
      end

      if (state_q == ST_LOOKUP) begin
        fill_stale_q <= 1'b0;
      end else if (invalidate && ((state_q == ST_FILL) || (state_q == ST_WAIT))) begin
        fill_stale_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_done) begin
      line_tag_q[index] <= tag;
    end
  end

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      addr_q  <= 16'd0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (accept) begin
            addr_q  <= req_addr;
            state_q <= ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          if (!hit) begin
            state_q <= ST_FILL;
          end else begin
            state_q <= ST_IDLE;
          end
        end
        ST_FILL: begin
          if (glb_gnt) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (glb_rvalid) begin
            state_q <= ST_REREAD;
          end
        end
        default: begin
          state_q <= ST_LOOKUP;
        end
      endcase
    end
  end

  assign req_ready  = (state_q == ST_IDLE);
  // A filled line is read back from the array rather than passed through, so
  // that buffer read data does not reach the requester's logic in its cycle.
  assign resp_valid = (state_q == ST_LOOKUP) && hit;
  assign resp_data  = ram_rdata;
  assign glb_req    = (state_q == ST_FILL);
  assign glb_addr   = addr_q;

endmodule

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
    glb_rdata,
    probe_flush,
    probe_valid,
    probe_ready,
    probe_addr,
    probe_want,
    probe_tag,
    probe_resp_valid,
    probe_resp_tag,
    prefetch_glb_req,
    prefetch_glb_addr,
    prefetch_glb_gnt,
    prefetch_glb_rvalid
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

  // PREFETCH PROBES (data of a wanted line on resp_data)
  input wire probe_flush;
  input wire probe_valid;
  output wire probe_ready;
  input wire [HSL_GLB_ADDR_W-1:0] probe_addr;
  input wire probe_want;
  input wire [1:0] probe_tag;
  output wire probe_resp_valid;
  output wire [1:0] probe_resp_tag;
  output wire prefetch_glb_req;
  output wire [HSL_GLB_ADDR_W-1:0] prefetch_glb_addr;
  input wire prefetch_glb_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire prefetch_glb_rvalid;  // seen by the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer INDEX_W = $clog2(LINES);
  localparam integer TAG_W = 16 - INDEX_W;
  localparam integer LAT = HSL_GLB_RD_LAT;

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOKUP = 3'd1;
  localparam [2:0] ST_FILL = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_REREAD = 3'd4;
  localparam [2:0] ST_MERGE = 3'd5;  // the missed word is already being prefetched

  reg  [        2:0] state_q;
  reg  [       15:0] addr_q;
  reg  [  LINES-1:0] line_valid_q;
  reg  [  TAG_W-1:0] line_tag_q           [0:LINES-1];
  reg                fill_stale_q;

  wire [INDEX_W-1:0] req_index;
  wire [INDEX_W-1:0] index;
  wire [  TAG_W-1:0] tag;
  wire               hit;
  wire               accept;
  wire               fill_done;
  wire               reread;
  wire               merge_match;
  wire [      255:0] ram_rdata;

  // PREFETCH WIRES
  wire               prefetch_write;
  wire [INDEX_W-1:0] prefetch_write_index;
  wire [  TAG_W-1:0] prefetch_write_tag;
  wire               prefetch_write_keep;
  wire               peek;
  wire [INDEX_W-1:0] peek_index;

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
  // A returning prefetch owns the array in its cycle, so a demand access
  // waits for the next one.
  assign accept    = req_valid && (state_q == ST_IDLE) && !prefetch_write;
  assign fill_done = (state_q == ST_WAIT) && glb_rvalid;
  assign reread    = (state_q == ST_REREAD) && !prefetch_write;

  // DATA ARRAY
  wire               ram_en;
  wire [INDEX_W-1:0] ram_addr;

  assign ram_en = accept || fill_done || reread || prefetch_write || peek;
  assign ram_addr = prefetch_write ? prefetch_write_index : peek ? peek_index :
      (state_q == ST_IDLE) ? req_index : index;

  hsl_ram_1p #(
      .WIDTH (256),
      .DEPTH (LINES),
      .ADDR_W(INDEX_W)
  ) u_data (
      .clk  (clk),
      .en   (ram_en),
      .we   (fill_done || prefetch_write),
      .addr (ram_addr),
      .wdata(glb_rdata),
      .rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
    end else if (accept) begin
      look_valid_q <= line_valid_q[req_index] && !invalidate;
    end else if (reread) begin
      look_valid_q <= line_valid_q[index] && !invalidate;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      look_tag_q <= line_tag_q[req_index];
    end else if (reread) begin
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
      end else if (prefetch_write) begin
        line_valid_q[prefetch_write_index] <= prefetch_write_keep;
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
    end else if (prefetch_write) begin
      line_tag_q[prefetch_write_index] <= prefetch_write_tag;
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
            state_q <= merge_match ? ST_MERGE : ST_FILL;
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
        ST_MERGE: begin
          if (!merge_match) begin
            state_q <= ST_REREAD;
          end
        end
        default: begin
          if (reread) begin
            state_q <= ST_LOOKUP;
          end
        end
      endcase
    end
  end

  assign req_ready  = (state_q == ST_IDLE) && !prefetch_write;
  // A filled line is read back from the array rather than passed through, so
  // that buffer read data does not reach the requester's logic in its cycle.
  assign resp_valid = (state_q == ST_LOOKUP) && hit;
  assign resp_data  = ram_rdata;
  assign glb_req    = (state_q == ST_FILL);
  assign glb_addr   = addr_q;

  // PROBE CHECK
  // A probe compares its tag in the cycle it is held. A hit that wants the
  // line waits for a peek slot, a miss for the fill slot, and either holds
  // the probe stage meanwhile. A miss on a word that a fill already reads
  // waits until the word is written and then hits, so no word is read twice
  // and a demand miss merged with a prefetch is not held up by a new one.
  reg                probe_held_q;
  reg  [       15:0] probe_addr_q;
  reg                probe_want_q;
  reg  [        1:0] probe_tag_q;
  wire [INDEX_W-1:0] probe_index;
  wire               probe_hit;
  wire               probe_pending;
  wire [    LAT-1:0] probe_flight_match;
  wire               probe_done;
  wire               peek_hit_load;
  wire               issue_load;
  reg                peek_hit_q;
  reg  [       15:0] peek_hit_addr_q;
  reg  [        1:0] peek_hit_tag_q;
  reg                issue_q;
  reg  [       15:0] issue_addr_q;
  reg                issue_want_q;
  reg  [        1:0] issue_tag_q;
  reg                issue_stale_q;

  assign probe_index = probe_addr_q[INDEX_W-1:0];
  assign probe_hit = line_valid_q[probe_index] && (line_tag_q[probe_index] == probe_addr_q[15:INDEX_W]);
  assign peek_hit_load = probe_held_q && probe_hit && probe_want_q && !peek_hit_q;
  assign probe_pending = (|probe_flight_match) || (issue_q && (issue_addr_q == probe_addr_q)) ||
      (((state_q == ST_FILL) || (state_q == ST_WAIT) || (state_q == ST_REREAD)) &&
       (addr_q == probe_addr_q));
  assign issue_load = probe_held_q && !probe_hit && !probe_pending && (!issue_q || prefetch_glb_gnt);
  assign probe_done = probe_held_q && ((probe_hit && !probe_want_q) || peek_hit_load || issue_load);
  assign probe_ready = !probe_held_q || probe_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_held_q <= 1'b0;
    end else if (probe_flush || invalidate) begin
      probe_held_q <= 1'b0;
    end else if (probe_ready) begin
      probe_held_q <= probe_valid;
    end
  end

  always @(posedge clk) begin
    if (probe_ready && probe_valid) begin
      probe_addr_q <= probe_addr;
      probe_want_q <= probe_want;
      probe_tag_q  <= probe_tag;
    end
  end

  // PREFETCH FILL ISSUE
  // An offered fill stays until granted. A swap marks it stale so that its
  // word is not kept.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q       <= 1'b0;
      issue_stale_q <= 1'b0;
    end else begin
      if (issue_load && !probe_flush && !invalidate) begin
        issue_q       <= 1'b1;
        issue_stale_q <= 1'b0;
      end else if (prefetch_glb_gnt) begin
        issue_q <= 1'b0;
      end

      if (invalidate && issue_q && !prefetch_glb_gnt) begin
        issue_stale_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_load) begin
      issue_addr_q <= probe_addr_q;
      issue_want_q <= probe_want_q;
      issue_tag_q  <= probe_tag_q;
    end
  end

  assign prefetch_glb_req  = issue_q;
  assign prefetch_glb_addr = issue_addr_q;

  // PREFETCH FILLS IN FLIGHT
  // One stage per cycle of read latency, so the last stage is the word on
  // the port in this cycle.
  reg  [LAT-1:0] flight_valid_q;
  reg  [LAT-1:0] flight_keep_q;
  reg  [LAT-1:0] flight_want_q;
  reg  [   15:0] flight_addr_q  [0:LAT-1];
  reg  [    1:0] flight_tag_q   [0:LAT-1];
  wire [LAT-1:0] flight_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= {LAT{1'b0}};
      flight_keep_q  <= {LAT{1'b0}};
      flight_want_q  <= {LAT{1'b0}};
    end else begin
      flight_valid_q <= {flight_valid_q[LAT-2:0], prefetch_glb_gnt};
      flight_keep_q <= {
        flight_keep_q[LAT-2:0] & {(LAT - 1) {!invalidate}},
        prefetch_glb_gnt && !issue_stale_q && !invalidate
      };
      flight_want_q <= {
        flight_want_q[LAT-2:0] & {(LAT - 1) {!probe_flush && !invalidate}},
        prefetch_glb_gnt && issue_want_q && !probe_flush && !invalidate
      };
    end
  end

  integer stage;
  always @(posedge clk) begin
    flight_addr_q[0] <= issue_addr_q;
    flight_tag_q[0]  <= issue_tag_q;
    for (stage = 1; stage < LAT; stage = stage + 1) begin
      flight_addr_q[stage] <= flight_addr_q[stage-1];
      flight_tag_q[stage]  <= flight_tag_q[stage-1];
    end
  end

  assign prefetch_write       = flight_valid_q[LAT-1];
  assign prefetch_write_index = flight_addr_q[LAT-1][INDEX_W-1:0];
  assign prefetch_write_tag   = flight_addr_q[LAT-1][15:INDEX_W];
  assign prefetch_write_keep  = flight_keep_q[LAT-1] && !invalidate;

  // A demand miss on a word that a prefetch is fetching waits for it and
  // then reads the line again, rather than fetching the word twice.
  genvar match_stage;
  generate
    for (match_stage = 0; match_stage < LAT; match_stage = match_stage + 1) begin : g_match
      assign flight_match[match_stage] = flight_valid_q[match_stage] &&
          (flight_addr_q[match_stage] == addr_q);
      assign probe_flight_match[match_stage] = flight_valid_q[match_stage] &&
          (flight_addr_q[match_stage] == probe_addr_q);
    end
  endgenerate

  assign merge_match = (|flight_match) || (issue_q && (issue_addr_q == addr_q));

  // PEEKS
  // A peek reads a prefetched line in a cycle the array is free and returns
  // it on resp_data the cycle after. The line is checked in that cycle
  // rather than before the read, to keep the tag select off the array's
  // address. No fill writes the array in a peek cycle, so the check sees
  // the line the peek read, and a line replaced before its peek is dropped.
  reg peek_fill_q;
  reg [15:0] peek_fill_addr_q;
  reg [1:0] peek_fill_tag_q;
  reg peek_q;
  reg [15:0] peek_addr_q;
  reg [1:0] peek_tag_q;
  wire peek_free;
  wire peek_fill;
  wire [15:0] peek_addr;
  wire [INDEX_W-1:0] peek_check_index;
  wire peek_live;

  assign peek_free = !(accept || fill_done || reread || prefetch_write);
  assign peek_fill = peek_fill_q;
  assign peek_addr = peek_fill ? peek_fill_addr_q : peek_hit_addr_q;
  assign peek_index = peek_addr[INDEX_W-1:0];
  assign peek = peek_free && (peek_fill_q || peek_hit_q);
  assign peek_check_index = peek_addr_q[INDEX_W-1:0];
  assign peek_live = line_valid_q[peek_check_index] &&
      (line_tag_q[peek_check_index] == peek_addr_q[15:INDEX_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_fill_q <= 1'b0;
      peek_hit_q  <= 1'b0;
      peek_q      <= 1'b0;
    end else if (probe_flush || invalidate) begin
      peek_fill_q <= 1'b0;
      peek_hit_q  <= 1'b0;
      peek_q      <= 1'b0;
    end else begin
      peek_q <= peek;
      if (prefetch_write && flight_want_q[LAT-1] && flight_keep_q[LAT-1]) begin
        peek_fill_q <= 1'b1;
      end else if (peek_free && peek_fill_q) begin
        peek_fill_q <= 1'b0;
      end
      if (peek_hit_load) begin
        peek_hit_q <= 1'b1;
      end else if (peek_free && !peek_fill_q) begin
        peek_hit_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (prefetch_write && flight_want_q[LAT-1]) begin
      peek_fill_addr_q <= flight_addr_q[LAT-1];
      peek_fill_tag_q  <= flight_tag_q[LAT-1];
    end
    if (peek_hit_load) begin
      peek_hit_addr_q <= probe_addr_q;
      peek_hit_tag_q  <= probe_tag_q;
    end
    if (peek) begin
      peek_addr_q <= peek_addr;
      peek_tag_q  <= peek_fill ? peek_fill_tag_q : peek_hit_tag_q;
    end
  end

  assign probe_resp_valid = peek_q && peek_live && !invalidate;
  assign probe_resp_tag   = peek_tag_q;

endmodule

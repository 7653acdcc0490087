// CIGAR runs and item penalties from traceback into the record assembly area.
module hsl_flt_runs (
    clk,
    rst_n,
    clear,
    discard,
    start,
    start_addr,
    start_word,
    start_fill,
    lead_clip,
    trail_clip,
    limit,
    done,
    run_count,
    penalty,
    penalty_count,
    item_overflow,
    area_overflow,
    tbk_flt_run_valid,
    flt_tbk_run_ready,
    tbk_flt_run,
    tbk_flt_pen_valid,
    flt_tbk_pen_ready,
    tbk_flt_pen,
    glb_req,
    glb_addr,
    glb_wdata,
    glb_gnt
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  // TILE
  input wire clear;
  input wire discard;
  input wire start;
  input wire [HSL_GLB_ADDR_W-1:0] start_addr;
  input wire [HSL_DATA_W-1:0] start_word;
  input wire [HSL_REC_FILL_W-1:0] start_fill;
  input wire [HSL_QPOS_W-1:0] lead_clip;
  input wire [HSL_QPOS_W-1:0] trail_clip;
  input wire [HSL_GLB_ADDR_W-1:0] limit;
  output wire done;
  output reg [HSL_RH_COUNT_W-1:0] run_count;
  output reg [HSL_RH_PENALTY_W-1:0] penalty;
  output reg [HSL_ITEM_ID_W-1:0] penalty_count;
  output reg item_overflow;
  output reg area_overflow;

  // TRACEBACK
  input wire tbk_flt_run_valid;
  output wire flt_tbk_run_ready;
  input wire [2*HSL_CRUN_W-1:0] tbk_flt_run;  // two runs, the second absent when of length 0
  input wire tbk_flt_pen_valid;
  output wire flt_tbk_pen_ready;
  input wire [HSL_IPEN_W-1:0] tbk_flt_pen;

  // BUFFER CLIENT
  output wire glb_req;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer ENTRY_W = 32;

  // STATES
  localparam [2:0] SK_IDLE = 3'd0;
  localparam [2:0] SK_LEAD = 3'd1;
  localparam [2:0] SK_RUN = 3'd2;
  localparam [2:0] SK_TRAIL = 3'd3;
  localparam [2:0] SK_FLUSH = 3'd4;
  localparam [2:0] SK_WRITE = 3'd5;
  localparam [2:0] SK_DONE = 3'd6;

  reg  [           2:0] state_q;
  reg  [           2:0] return_q;
  reg  [        GA-1:0] addr_q;
  reg  [HSL_DATA_W-1:0] word_q;
  reg  [           3:0] fill_q;
  reg  [HSL_QPOS_W-1:0] trail_q;
  reg  [        GA-1:0] limit_q;

  // ENTRIES OF THE CYCLE
  // Traceback sends up to two runs at once, so a cycle adds up to two
  // entries. When only one place is left in the word, the second entry
  // waits in the spill register and opens the next word.
  reg                   push;
  reg                   push_two;
  reg  [   ENTRY_W-1:0] push_entry;
  reg  [   ENTRY_W-1:0] push_second;
  reg  [           2:0] push_next;
  reg                   spill_valid_q;
  reg  [   ENTRY_W-1:0] spill_q;
  wire [HSL_DATA_W-1:0] word_next;
  wire [           3:0] fill_next;
  wire [           3:0] fill_second;

  always @(*) begin
    push        = 1'b0;
    push_two    = 1'b0;
    push_entry  = {ENTRY_W{1'b0}};
    push_second = {ENTRY_W{1'b0}};
    push_next   = state_q;
    case (state_q)
      SK_LEAD: begin
        push       = (lead_clip != {HSL_QPOS_W{1'b0}});
        push_entry = {lead_clip[HSL_CIGAR_LEN_W-1:0], HSL_CIGAR_S};
        push_next  = SK_RUN;
      end
      SK_RUN: begin
        push = tbk_flt_run_valid && !discard;
        push_two = push &&
            (tbk_flt_run[HSL_CRUN_W+HSL_CRUN_LEN_LSB+:HSL_CIGAR_LEN_W] != {HSL_CIGAR_LEN_W{1'b0}});
        push_entry = {
          tbk_flt_run[HSL_CRUN_LEN_LSB+:HSL_CIGAR_LEN_W],
          tbk_flt_run[HSL_CRUN_OP_LSB+:HSL_CIGAR_OP_W]
        };
        push_second = {
          tbk_flt_run[HSL_CRUN_W+HSL_CRUN_LEN_LSB+:HSL_CIGAR_LEN_W],
          tbk_flt_run[HSL_CRUN_W+HSL_CRUN_OP_LSB+:HSL_CIGAR_OP_W]
        };
        push_next = (tbk_flt_run[HSL_CRUN_TILE_END_BIT] ||
                     tbk_flt_run[HSL_CRUN_W+HSL_CRUN_TILE_END_BIT]) ? SK_TRAIL : SK_RUN;
      end
      SK_TRAIL: begin
        push       = (trail_q != {HSL_QPOS_W{1'b0}});
        push_entry = {trail_q[HSL_CIGAR_LEN_W-1:0], HSL_CIGAR_S};
        push_next  = SK_FLUSH;
      end
      default: begin
        push_next = state_q;
      end
    endcase
  end

  assign fill_second = fill_q + 4'd1;
  assign fill_next   = fill_q + {3'd0, push} + {3'd0, push_two};

  genvar e;
  generate
    for (e = 0; e < 8; e = e + 1) begin : g_entry
      assign word_next[e*ENTRY_W+:ENTRY_W] = (fill_q[2:0] == e) ? push_entry :
          (push_two && (fill_second == e)) ? push_second : word_q[e*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= SK_IDLE;
      return_q      <= SK_IDLE;
      addr_q        <= {GA{1'b0}};
      word_q        <= {HSL_DATA_W{1'b0}};
      fill_q        <= 4'd0;
      spill_valid_q <= 1'b0;
      spill_q       <= {ENTRY_W{1'b0}};
      trail_q       <= {HSL_QPOS_W{1'b0}};
      limit_q       <= {GA{1'b0}};
      run_count     <= 32'd0;
      area_overflow <= 1'b0;
    end else begin
      // An unmapped tile never starts collection, so its flags clear here.
      if (clear) begin
        run_count     <= 32'd0;
        area_overflow <= 1'b0;
      end
      case (state_q)
        SK_IDLE: begin
          if (start && !discard) begin
            addr_q        <= start_addr;
            word_q        <= start_word;
            fill_q        <= {1'b0, start_fill};
            trail_q       <= trail_clip;
            limit_q       <= limit;
            run_count     <= 32'd0;
            area_overflow <= 1'b0;
            state_q       <= SK_LEAD;
          end
        end
        SK_LEAD, SK_RUN, SK_TRAIL: begin
          if (discard) begin
            state_q <= SK_IDLE;
          end else if (push) begin
            word_q        <= word_next;
            fill_q        <= fill_next;
            run_count     <= run_count + {31'd0, push} + {31'd0, push_two};
            spill_valid_q <= fill_next[3] && (fill_next[2:0] != 3'd0);
            spill_q       <= push_second;
            if (fill_next[3]) begin
              return_q <= push_next;
              state_q  <= SK_WRITE;
            end else begin
              state_q <= push_next;
            end
          end else if (state_q != SK_RUN) begin
            state_q <= push_next;
          end
        end
        SK_FLUSH: begin
          if (discard) begin
            state_q <= SK_IDLE;
          end else if (fill_q != 4'd0) begin
            return_q <= SK_DONE;
            state_q  <= SK_WRITE;
          end else begin
            state_q <= SK_DONE;
          end
        end
        SK_WRITE: begin
          if (glb_gnt || (addr_q >= limit_q)) begin
            area_overflow <= area_overflow || (addr_q >= limit_q);
            addr_q <= addr_q + 16'd1;
            word_q <= {{(HSL_DATA_W - ENTRY_W) {1'b0}}, spill_valid_q ? spill_q : {ENTRY_W{1'b0}}};
            fill_q <= {3'd0, spill_valid_q};
            spill_valid_q <= 1'b0;
            state_q <= return_q;
          end
        end
        default: begin
          state_q <= SK_IDLE;
        end
      endcase
    end
  end

  // A released tile's runs are taken and dropped. A word write already
  // requested completes first, because the buffer port keeps a request until
  // its grant.
  assign flt_tbk_run_ready = (state_q == SK_RUN) || discard;
  assign glb_req = (state_q == SK_WRITE) && (addr_q < limit_q);
  assign glb_addr = addr_q;
  assign glb_wdata = word_q;
  assign done = (state_q == SK_DONE);

  // PENALTIES
  wire [HSL_IPEN_PENALTY_W-1:0] item_penalty;
  wire [  HSL_RH_PENALTY_W-1:0] penalty_next;

  assign item_penalty = tbk_flt_pen[HSL_IPEN_PENALTY_LSB+:HSL_IPEN_PENALTY_W];

  hsl_carry_select #(
      .WIDTH(HSL_RH_PENALTY_W)
  ) u_penalty_sum (
      .a     (penalty),
      .b     (item_penalty[HSL_RH_PENALTY_W-1:0]),
      .result(penalty_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      penalty       <= 32'd0;
      penalty_count <= 16'd0;
      item_overflow <= 1'b0;
    end else if (clear) begin
      penalty       <= 32'd0;
      penalty_count <= 16'd0;
      item_overflow <= 1'b0;
    end else if (tbk_flt_pen_valid) begin
      penalty       <= penalty_next;
      penalty_count <= penalty_count + 16'd1;
      item_overflow <= item_overflow | tbk_flt_pen[HSL_IPEN_OVERFLOW_BIT];
    end
  end

  assign flt_tbk_pen_ready = 1'b1;

endmodule

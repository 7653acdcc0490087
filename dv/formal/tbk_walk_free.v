// Stand-in for hsl_tbk_walk that walks for a free time and hands out one to three entries.
module hsl_tbk_walk (
    clk,
    rst_n,
    pen_o1,
    pen_e1,
    pen_o2,
    pen_e2,
    in_valid,
    in_ready,
    in_end,
    in_tail,
    in_release,
    discard,
    idle,
    hold,
    spad_req,
    spad_row,
    spad_region,
    spad_addr,
    spad_rvalid,
    spad_rdata,
    free_valid,
    free_row,
    free_words,
    out_valid,
    out_ready,
    out_runs,
    out_item,
    out_last,
    out_pen
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  localparam integer WALK_MAX = 2;  // cycles of a walk at most

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_PEN_W-1:0] pen_o1;
  input wire [HSL_PEN_W-1:0] pen_e1;
  input wire [HSL_PEN_W-1:0] pen_o2;
  input wire [HSL_PEN_W-1:0] pen_e2;
  input wire [HSL_SPAD_WORD_ADDR_W-1:0] in_tail;
  input wire spad_rvalid;
  input wire [HSL_SPAD_WORD_W-1:0] spad_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire in_valid;
  output wire in_ready;
  input wire [HSL_AEND_W-1:0] in_end;
  input wire in_release;
  input wire discard;
  output wire idle;
  output wire hold;
  output wire spad_req;
  output wire [HSL_ROW_ID_W-1:0] spad_row;
  output wire [HSL_SPAD_REGION_SEL_W-1:0] spad_region;
  output wire [HSL_SPAD_WORD_ADDR_W-1:0] spad_addr;
  output wire free_valid;
  output wire [HSL_ROW_ID_W-1:0] free_row;
  output wire [HSL_SPAD_FREE_W-1:0] free_words;
  output wire out_valid;
  input wire out_ready;
  output wire [2*(HSL_CIGAR_OP_W+HSL_ITEM_LEN_W):0] out_runs;
  output wire [HSL_ITEM_ID_W-1:0] out_item;
  output wire out_last;
  output wire [HSL_IPEN_W-1:0] out_pen;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WALK = 2'd1;
  localparam [1:0] ST_FREE = 2'd2;
  localparam [1:0] ST_HAND = 2'd3;

  (* anyseq *) reg walk_end;
  (* anyconst *) reg [1:0] entries_pick;

  reg [1:0] state_q;
  reg [1:0] timer_q;
  reg [1:0] left_q;
  reg release_q;
  reg [HSL_ROW_ID_W-1:0] row_q;
  reg [HSL_ITEM_ID_W-1:0] id_q;
  reg last_q;

  assign in_ready = (state_q == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= ST_IDLE;
      timer_q   <= 2'd0;
      left_q    <= 2'd0;
      release_q <= 1'b0;
      row_q     <= {HSL_ROW_ID_W{1'b0}};
      id_q      <= {HSL_ITEM_ID_W{1'b0}};
      last_q    <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (in_valid) begin
            state_q   <= ST_WALK;
            timer_q   <= 2'd0;
            left_q    <= (entries_pick == 2'd0) ? 2'd1 : entries_pick;
            release_q <= in_release;
            row_q     <= in_end[HSL_AEND_ROW_LSB+:HSL_ROW_ID_W];
            id_q      <= in_end[HSL_AEND_ID_LSB+:HSL_ITEM_ID_W];
            last_q    <= in_end[HSL_AEND_LAST_BIT];
          end
        end
        ST_WALK: begin
          timer_q <= timer_q + 2'd1;
          if (walk_end || timer_q == WALK_MAX[1:0] - 2'd1) begin
            state_q <= ST_FREE;
          end
        end
        ST_FREE: begin
          state_q <= release_q ? ST_IDLE : ST_HAND;
        end
        default: begin
          if (discard) begin
            state_q <= ST_IDLE;
          end else if (out_ready) begin
            left_q <= left_q - 2'd1;
            if (left_q == 2'd1) begin
              state_q <= ST_IDLE;
            end
          end
        end
      endcase
    end
  end

  // One match run per entry, the end mark on the last.
  assign out_valid = (state_q == ST_HAND) && !discard;
  assign out_runs = {
    (left_q == 2'd1),
    {(HSL_CIGAR_OP_W + HSL_ITEM_LEN_W) {1'b0}},
    {{(HSL_ITEM_LEN_W - 1) {1'b0}}, 1'b1},
    HSL_CIGAR_EQ[HSL_CIGAR_OP_W-1:0]
  };
  assign out_item = id_q;
  assign out_last = last_q;
  assign out_pen = {{(HSL_IPEN_W - HSL_ITEM_ID_W) {1'b0}}, id_q};

  assign idle = (state_q == ST_IDLE);
  assign hold = (state_q == ST_WALK) || (state_q == ST_FREE);
  assign spad_req = 1'b0;
  assign spad_row = row_q;
  assign spad_region = {HSL_SPAD_REGION_SEL_W{1'b0}};
  assign spad_addr = {HSL_SPAD_WORD_ADDR_W{1'b0}};
  assign free_valid = (state_q == ST_FREE);
  assign free_row = row_q;
  assign free_words = {HSL_SPAD_FREE_W{1'b0}};

endmodule

// The R by 12 PE array, shared by the chaining control and the row controllers.
module hsl_pea_array #(
    parameter integer ROWS = 16
) (
    clk,
    rst_n,
    chain_row_advance,
    chain_row_valid,
    chain_row_shift,
    chain_row_clear,
    chain_row_gamma,
    chain_row_max_gap,
    chain_row_anchor,
    chain_row_span,
    chain_row_base,
    chain_entry_pred,
    chain_gc_cand,
    array_chain_valid,
    array_chain_score,
    array_chain_busy,
    row_own,
    row_src_load,
    row_src,
    row_q_len,
    row_p_len,
    row_compute,
    row_extend,
    row_fix,
    row_fix_offset,
    row_finish,
    array_lane_m,
    array_lane_query,
    array_wbuf
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_bank.vh"

  localparam integer PES = HSL_PE_PER_ROW;
  localparam integer SLOTS = PES * ROWS;
  localparam integer OFF_W = HSL_OFFSET_W;
  localparam integer LEN_W = HSL_ITEM_ROW_LEN_W;
  localparam integer DIAG_W = HSL_PE_DIAG_W;
  localparam integer POS_W = HSL_PE_POS_W;
  localparam integer PRED_W = HSL_PE_PRED_W;
  localparam integer ANCHOR_W = HSL_PE_ANCHOR_W;
  localparam integer SRC_W = HSL_PE_SRC_W;
  localparam integer WBUF_W = HSL_PE_WBUF_W;
  localparam integer SCORE_W = HSL_PE_SCORE_W;
  localparam integer GC_SLOTS = HSL_KGC_MAX;

  input wire clk;
  input wire rst_n;

  // CHAINING CONTROL
  input wire [ROWS-1:0] chain_row_advance;
  input wire [ROWS-1:0] chain_row_valid;
  input wire [ROWS-1:0] chain_row_shift;
  input wire [ROWS-1:0] chain_row_clear;
  input wire [HSL_GAMMA_W*ROWS-1:0] chain_row_gamma;
  input wire [HSL_GAP_W*ROWS-1:0] chain_row_max_gap;
  input wire [ANCHOR_W*ROWS-1:0] chain_row_anchor;
  input wire [HSL_SPAN_W*ROWS-1:0] chain_row_span;
  input wire [HSL_SCORE_W*ROWS-1:0] chain_row_base;
  input wire [ANCHOR_W-1:0] chain_entry_pred;
  input wire [HSL_GCAND_W*GC_SLOTS-1:0] chain_gc_cand;
  output wire [SLOTS-1:0] array_chain_valid;
  output wire [SCORE_W*SLOTS-1:0] array_chain_score;
  output wire [ROWS-1:0] array_chain_busy;

  // ROW CONTROLLERS
  input wire [ROWS-1:0] row_own;
  input wire [ROWS-1:0] row_src_load;
  input wire [SRC_W*SLOTS-1:0] row_src;
  input wire [LEN_W*ROWS-1:0] row_q_len;
  input wire [LEN_W*ROWS-1:0] row_p_len;
  input wire [ROWS-1:0] row_compute;
  input wire [ROWS-1:0] row_extend;
  input wire [SLOTS-1:0] row_fix;
  input wire [OFF_W*SLOTS-1:0] row_fix_offset;
  input wire [ROWS-1:0] row_finish;
  output wire [OFF_W*SLOTS-1:0] array_lane_m;
  output wire [POS_W*SLOTS-1:0] array_lane_query;
  output wire [WBUF_W*SLOTS-1:0] array_wbuf;

  // WINDOW CHAIN
  // Slot 0 takes the entering anchor, and every later slot the one before it.
  wire [SLOTS:0] chain_valid;
  wire [PRED_W-1:0] chain_pred[0:SLOTS];
  wire [SLOTS-1:0] pe_busy;

  assign chain_valid[0] = chain_entry_pred[0];
  assign chain_pred[0]  = chain_entry_pred[ANCHOR_W-1:1];

  genvar row;
  genvar lane;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [ANCHOR_W-1:0] anchor;

      // Gamma is a job constant, so the array registers it once more per row
      // and the stage 3 multiplies start from a register of this unit.
      reg [HSL_GAMMA_W-1:0] gamma_q;

      always @(posedge clk) begin
        gamma_q <= chain_row_gamma[row*HSL_GAMMA_W+:HSL_GAMMA_W];
      end

      assign anchor = chain_row_anchor[row*ANCHOR_W+:ANCHOR_W];
      assign array_chain_busy[row] = |pe_busy[row*PES+:PES];

      for (lane = 0; lane < PES; lane = lane + 1) begin : g_pe
        localparam integer SLOT = row * PES + lane;
        wire [SRC_W-1:0] src;
        wire             gc_valid;
        wire [     15:0] gc_distance;

        assign src = row_src[SLOT*SRC_W+:SRC_W];

        if (SLOT < GC_SLOTS) begin : g_gc_slot
          assign gc_valid = chain_gc_cand[SLOT*HSL_GCAND_W+HSL_GCAND_VALID_BIT];
          assign gc_distance = chain_gc_cand[SLOT*HSL_GCAND_W+HSL_GCAND_D_LSB+:16];
        end else begin : g_no_slot
          assign gc_valid = 1'b0;
          assign gc_distance = 16'd0;
        end

        hsl_pea_pe #(
            .OFF_W (OFF_W),
            .DIAG_W(DIAG_W),
            .LEN_W (LEN_W)
        ) u_pe (
            .clk            (clk),
            .rst_n          (rst_n),
            .row_own        (row_own[row]),
            .advance        (chain_row_advance[row]),
            .op_valid       (chain_row_valid[row]),
            .shift          (chain_row_shift[row]),
            .clear          (chain_row_clear[row]),
            .gamma          (gamma_q),
            .max_gap        (chain_row_max_gap[row*HSL_GAP_W+:HSL_GAP_W]),
            .cur_gc         (anchor[HSL_PE_ANCHOR_GC_BIT]),
            .cur_vertex     (anchor[HSL_PE_ANCHOR_PRED_LSB+HSL_PE_PRED_VERTEX_LSB+:16]),
            .cur_r_end      (anchor[HSL_PE_ANCHOR_PRED_LSB+HSL_PE_PRED_R_END_LSB+:16]),
            .cur_q_end      (anchor[HSL_PE_ANCHOR_PRED_LSB+HSL_PE_PRED_Q_END_LSB+:32]),
            .cur_span       (chain_row_span[row*HSL_SPAN_W+:HSL_SPAN_W]),
            .gc_base        (chain_row_base[row*HSL_SCORE_W+:HSL_SCORE_W]),
            .gc_valid       (gc_valid),
            .gc_distance    (gc_distance),
            .shift_in_valid (chain_valid[SLOT]),
            .shift_in_pred  (chain_pred[SLOT]),
            .shift_out_valid(chain_valid[SLOT+1]),
            .shift_out_pred (chain_pred[SLOT+1]),
            .direct_valid   (1'b0),
            .direct_pred    ({PRED_W{1'b0}}),
            .score_valid    (array_chain_valid[SLOT]),
            .score          (array_chain_score[SLOT*SCORE_W+:SCORE_W]),
            .chain_busy     (pe_busy[SLOT]),
            .src_load       (row_src_load[row]),
            .mis_src        (src[HSL_PE_SRC_MIS_LSB+:OFF_W]),
            .ins1_src       (src[HSL_PE_SRC_INS1_LSB+:OFF_W]),
            .del1_src       (src[HSL_PE_SRC_DEL1_LSB+:OFF_W]),
            .ins2_src       (src[HSL_PE_SRC_INS2_LSB+:OFF_W]),
            .del2_src       (src[HSL_PE_SRC_DEL2_LSB+:OFF_W]),
            .src_diag       (src[HSL_PE_SRC_DIAG_LSB+:DIAG_W]),
            .src_lane_on    (src[HSL_PE_SRC_LANE_ON_BIT]),
            .src_origin     (src[HSL_PE_SRC_ORIGIN_BIT]),
            .q_len          (row_q_len[row*LEN_W+:LEN_W]),
            .p_len          (row_p_len[row*LEN_W+:LEN_W]),
            .compute        (row_compute[row]),
            .extend         (row_extend[row]),
            .fix            (row_fix[SLOT]),
            .fix_offset     (row_fix_offset[SLOT*OFF_W+:OFF_W]),
            .finish         (row_finish[row]),
            .lane_m         (array_lane_m[SLOT*OFF_W+:OFF_W]),
            .lane_query     (array_lane_query[SLOT*POS_W+:POS_W]),
            .wbuf_m         (array_wbuf[SLOT*WBUF_W+HSL_PE_LANE_M_LSB+:OFF_W]),
            .wbuf_ins1      (array_wbuf[SLOT*WBUF_W+HSL_PE_LANE_INS1_LSB+:OFF_W]),
            .wbuf_del1      (array_wbuf[SLOT*WBUF_W+HSL_PE_LANE_DEL1_LSB+:OFF_W]),
            .wbuf_ins2      (array_wbuf[SLOT*WBUF_W+HSL_PE_LANE_INS2_LSB+:OFF_W]),
            .wbuf_del2      (array_wbuf[SLOT*WBUF_W+HSL_PE_LANE_DEL2_LSB+:OFF_W]),
            .wbuf_diag      (array_wbuf[SLOT*WBUF_W+HSL_PE_WBUF_DIAG_LSB+:DIAG_W])
        );
      end
    end
  endgenerate

endmodule

// Processing element: a window predecessor in chaining mode, one diagonal in the wavefront modes.
module hsl_pea_pe #(
    parameter integer OFF_W = 16,
    parameter integer DIAG_W = 14,
    parameter integer LEN_W = 12,
    parameter integer DIRECT_PRED = 0  // score the predecessor port, as the rescan lane does
) (
    clk,
    rst_n,
    row_own,
    advance,
    op_valid,
    shift,
    clear,
    gamma,
    max_gap,
    cur_gc,
    cur_vertex,
    cur_r_end,
    cur_q_end,
    cur_span,
    gc_base,
    gc_valid,
    gc_distance,
    shift_in_valid,
    shift_in_pred,
    shift_out_valid,
    shift_out_pred,
    direct_valid,
    direct_pred,
    score_valid,
    score,
    chain_busy,
    src_load,
    mis_src,
    ins1_src,
    del1_src,
    ins2_src,
    del2_src,
    src_diag,
    src_lane_on,
    src_origin,
    q_len,
    p_len,
    compute,
    extend,
    fix,
    fix_offset,
    finish,
    lane_m,
    lane_query,
    wbuf_m,
    wbuf_ins1,
    wbuf_del1,
    wbuf_ins2,
    wbuf_del2,
    wbuf_diag
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_bank.vh"

  input wire clk;
  input wire rst_n;
  input wire row_own;  // the row controller holds the banks

  // CHAINING
  input wire advance;
  input wire op_valid;  // an operation is in stage 0
  input wire shift;
  input wire clear;
  input wire [HSL_GAMMA_W-1:0] gamma;
  input wire [HSL_GAP_W-1:0] max_gap;
  input wire cur_gc;
  input wire [HSL_VERTEX_W-1:0] cur_vertex;
  input wire [HSL_AN_R_END_W-1:0] cur_r_end;
  input wire [HSL_QPOS_W-1:0] cur_q_end;
  input wire [HSL_SPAN_W-1:0] cur_span;
  input wire [HSL_SCORE_W-1:0] gc_base;
  input wire gc_valid;
  input wire [HSL_GCAND_D_W-1:0] gc_distance;
  input wire shift_in_valid;
  input wire [HSL_PE_PRED_W-1:0] shift_in_pred;  // q_end, r_end, vertex
  output wire shift_out_valid;
  output wire [HSL_PE_PRED_W-1:0] shift_out_pred;
  input wire direct_valid;
  input wire [HSL_PE_PRED_W-1:0] direct_pred;
  output wire score_valid;
  output wire [HSL_PE_SCORE_W-1:0] score;
  output wire chain_busy;

  // WAVEFRONT
  input wire src_load;
  input wire [OFF_W-1:0] mis_src;  // M at s-x, diagonal k
  input wire [OFF_W-1:0] ins1_src;  // max of M at s-o1-e1 and I1 at s-e1, diagonal k+1
  input wire [OFF_W-1:0] del1_src;  // max of M at s-o1-e1 and D1 at s-e1, diagonal k-1
  input wire [OFF_W-1:0] ins2_src;
  input wire [OFF_W-1:0] del2_src;
  input wire [DIAG_W-1:0] src_diag;
  input wire src_lane_on;
  input wire src_origin;
  input wire [LEN_W-1:0] q_len;
  input wire [LEN_W-1:0] p_len;
  input wire compute;
  input wire extend;
  input wire fix;
  input wire [OFF_W-1:0] fix_offset;
  input wire finish;
  output wire [OFF_W-1:0] lane_m;
  output wire [HSL_PE_POS_W-1:0] lane_query;  // query position of lane_m
  output wire [OFF_W-1:0] wbuf_m;
  output wire [OFF_W-1:0] wbuf_ins1;
  output wire [OFF_W-1:0] wbuf_del1;
  output wire [OFF_W-1:0] wbuf_ins2;
  output wire [OFF_W-1:0] wbuf_del2;
  output wire [DIAG_W-1:0] wbuf_diag;

  localparam integer POS_W = HSL_PE_POS_W;
  localparam integer OP_W = HSL_PE_SCORE_W;  // shared subtractors
  localparam signed [OFF_W-1:0] NULL_OFFSET = -(1 <<< (OFF_W - 2));
  localparam signed [OFF_W-1:0] ONE = 1;

  // F(e, m) = round(16 log2(1 + m/64)) for e <= 6, and with m + 0.5 for e >= 7.
  localparam [319:0] LOG_EXACT = 320'h841ef7bdef739ce735ad6b58c6316b5ad6a529494a5284210739ce6318a52948420c631084108400;
  localparam [319:0] LOG_MIDPOINT = 320'h8420f7bdef739ce735ad6b58c6318b5ad6a529494a5294210739ce6318c529484210631884208420;
  localparam [31:0] ROUND_HALF = 32'd128;

  // True when a == b + 1, with no carry chain. a + ~b is zero modulo 2^16
  // exactly when the sum bit of every position equals the carry from the
  // position below, and that carry is then the OR of the pair below. The
  // top value of b is excluded because b + 1 wraps there.
  function one_above;
    input [15:0] a;
    input [15:0] b;
    reg [15:0] sum_bit;
    reg [15:0] carry_in;
    begin
      sum_bit   = a ^ ~b;
      carry_in  = {a[14:0] | ~b[14:0], 1'b0};
      one_above = (sum_bit == carry_in) && !(&b);
    end
  endfunction

  function [OP_W-1:0] widen_offset;
    input signed [OFF_W-1:0] value;
    begin
      widen_offset = {{(OP_W - OFF_W) {value[OFF_W-1]}}, value};
    end
  endfunction

  function [OP_W-1:0] widen_diag;
    input signed [DIAG_W-1:0] value;
    begin
      widen_diag = {{(OP_W - DIAG_W) {value[DIAG_W-1]}}, value};
    end
  endfunction

  // BANKS
  // The banks hold the chaining stages in chaining mode and the wavefront
  // lanes otherwise. A bank follows chaining unless its row holds it.
  (* keep *)
  reg  [     HSL_PE_SRC_W-1:0] src_q;
  (* keep *)
  reg  [    HSL_PE_LANE_W-1:0] lane_q;
  (* keep *)
  reg  [    HSL_PE_WBUF_W-1:0] wbuf_q;
  reg                          win_valid_q;
  reg                          valid1_q;
  reg                          valid2_q;
  reg                          valid3_q;
  reg                          valid4_q;
  reg                          valid5_q;

  // OWNER COPIES
  // Every shared operator and every bank reads its own registered copy of
  // the bank owner, so that no copy drives more than about fifty selects.
  // The row takes the banks at the start of an item, many cycles before its
  // first compute, so the lag is harmless. A PE outside the array only
  // chains, so its copies are constants and its wavefront logic goes away.
  wire [HSL_PE_OWN_COPIES-1:0] own_chain;
  wire                         chain_sel;

  genvar copy;
  generate
    if (DIRECT_PRED != 0) begin : g_chain_only
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_row_own = row_own;
      /* verilator lint_on UNUSEDSIGNAL */

      assign own_chain = {HSL_PE_OWN_COPIES{1'b1}};
    end else begin : g_owner
      for (copy = 0; copy < HSL_PE_OWN_COPIES; copy = copy + 1) begin : g_copy
        (* keep *)
        reg own_chain_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            own_chain_q <= 1'b1;
          end else begin
            own_chain_q <= !row_own;
          end
        end

        assign own_chain[copy] = own_chain_q;
      end
    end
  endgenerate

  assign chain_sel  = own_chain[HSL_PE_OWN_CTRL];
  assign chain_busy = valid1_q || valid2_q || valid3_q || valid4_q || valid5_q;

  // PREDECESSOR
  wire        pred_valid;
  wire [63:0] pred;

  // A PE of the array scores its window entry. The rescan lane's PE scores
  // the far store entry on its port in the same cycle and holds none.
  generate
    if (DIRECT_PRED != 0) begin : g_direct
      assign pred_valid = direct_valid;
      assign pred = direct_pred;
    end else begin : g_window
      /* verilator lint_off UNUSEDSIGNAL */
      wire [HSL_PE_PRED_W:0] unused_direct = {direct_valid, direct_pred};
      /* verilator lint_on UNUSEDSIGNAL */

      assign pred_valid = win_valid_q;
      assign pred = src_q[63:0];
    end
  endgenerate

  assign shift_out_valid = win_valid_q;
  assign shift_out_pred  = src_q[63:0];

  // STAGE FIELDS
  wire                     gc1 = lane_q[HSL_PE_S1_GC_BIT];
  wire signed [      16:0] dr1 = lane_q[HSL_PE_S1_DR_LSB+:17];
  wire                     dq_fits1 = lane_q[HSL_PE_S1_DQ_FITS_BIT];
  wire        [      15:0] dq1 = lane_q[HSL_PE_S1_DQ_LSB+:16];
  wire                     gc2 = lane_q[HSL_PE_S2_GC_BIT];
  wire        [      15:0] distance2 = lane_q[HSL_PE_S2_DISTANCE_LSB+:16];
  wire        [       7:0] match2 = lane_q[HSL_PE_S2_MATCH_LSB+:8];
  wire                     gc3 = wbuf_q[HSL_PE_S3_GC_BIT];
  wire        [      23:0] product_low3 = wbuf_q[HSL_PE_S3_LOW_LSB+:24];
  wire        [      23:0] product_high3 = wbuf_q[HSL_PE_S3_HIGH_LSB+:24];
  wire        [       4:0] exponent3 = wbuf_q[HSL_PE_S3_EXPONENT_LSB+:5];
  wire        [       5:0] mantissa3 = wbuf_q[HSL_PE_S3_MANTISSA_LSB+:6];
  wire        [       7:0] match3 = wbuf_q[HSL_PE_S3_MATCH_LSB+:8];
  wire        [      23:0] penalty4 = lane_q[HSL_PE_S4_PENALTY_LSB+:24];
  wire        [      23:0] base4 = lane_q[HSL_PE_S4_BASE_LSB+:24];

  wire signed [ OFF_W-1:0] src_mis = src_q[HSL_PE_SRC_MIS_LSB+:OFF_W];
  wire signed [ OFF_W-1:0] src_ins1 = src_q[HSL_PE_SRC_INS1_LSB+:OFF_W];
  wire signed [ OFF_W-1:0] src_del1 = src_q[HSL_PE_SRC_DEL1_LSB+:OFF_W];
  wire signed [ OFF_W-1:0] src_ins2 = src_q[HSL_PE_SRC_INS2_LSB+:OFF_W];
  wire signed [ OFF_W-1:0] src_del2 = src_q[HSL_PE_SRC_DEL2_LSB+:OFF_W];
  wire signed [DIAG_W-1:0] diag = src_q[HSL_PE_SRC_DIAG_LSB+:DIAG_W];
  wire                     lane_on = src_q[HSL_PE_SRC_LANE_ON_BIT];
  wire                     origin = src_q[HSL_PE_SRC_ORIGIN_BIT];

  // SHARED INCREMENTER
  // Chaining stage 3 forms d + 1, the wavefront the M candidate from M at s-x.
  wire        [      16:0] inc_in;
  wire        [      16:0] inc_out;

  assign inc_in  = own_chain[HSL_PE_OWN_INC] ? {1'b0, distance2} : {src_mis[OFF_W-1], src_mis};
  assign inc_out = inc_in + 17'd1;

  // CANDIDATES
  wire signed [OFF_W-1:0] mis_raw;
  wire signed [OFF_W-1:0] ins1_raw;
  wire signed [OFF_W-1:0] del1_raw;
  wire signed [OFF_W-1:0] ins2_raw;
  wire signed [OFF_W-1:0] del2_raw;

  assign mis_raw  = inc_out[OFF_W-1:0];
  assign ins1_raw = src_ins1;
  assign del1_raw = src_del1 + ONE;
  assign ins2_raw = src_ins2;
  assign del2_raw = src_del2 + ONE;

  // SHARED SUBTRACTORS
  // Chaining: dr and the low half of dq in stage 1, dr - dq and dq - dr in
  // stage 2, the score in stage 5. Wavefront: the query position h - k of
  // the five candidates, with the + 1 of M, D1 and D2 taken as a third
  // operand so that no incrementer stands in front of them.
  wire [OP_W-1:0] sub_a     [0:4];
  wire [OP_W-1:0] sub_b     [0:4];
  wire [     4:0] sub_c;
  wire [OP_W-1:0] sub_y     [0:4];
  wire [     4:0] sub_chain;

  assign sub_chain = own_chain[HSL_PE_OWN_SUB+:5];

  assign sub_a[0]  = sub_chain[0] ? {10'd0, cur_r_end} : widen_offset(src_mis);
  assign sub_b[0]  = sub_chain[0] ? {10'd0, pred[HSL_PE_PRED_R_END_LSB+:16]} : widen_diag(diag);
  assign sub_c[0]  = !sub_chain[0];
  assign sub_a[1]  = sub_chain[1] ? {10'd0, cur_q_end[15:0]} : widen_offset(src_ins1);
  assign sub_b[1]  = sub_chain[1] ? {10'd0, pred[HSL_PE_PRED_Q_END_LSB+:16]} : widen_diag(diag);
  assign sub_c[1]  = 1'b0;
  assign sub_a[2]  = sub_chain[2] ? {{9{dr1[16]}}, dr1} : widen_offset(src_del1);
  assign sub_b[2]  = sub_chain[2] ? {10'd0, dq1} : widen_diag(diag);
  assign sub_c[2]  = !sub_chain[2];
  assign sub_a[3]  = sub_chain[3] ? {10'd0, dq1} : widen_offset(src_ins2);
  assign sub_b[3]  = sub_chain[3] ? {10'd0, dr1[15:0]} : widen_diag(diag);
  assign sub_c[3]  = 1'b0;
  assign sub_a[4]  = sub_chain[4] ? {2'b0, base4} : widen_offset(src_del2);
  assign sub_b[4]  = sub_chain[4] ? {2'b0, penalty4} : widen_diag(diag);
  assign sub_c[4]  = !sub_chain[4];

  genvar op;
  generate
    for (op = 0; op < 5; op = op + 1) begin : g_sub
      assign sub_y[op] = sub_a[op] - sub_b[op] + {{(OP_W - 1) {1'b0}}, sub_c[op]};
    end
  endgenerate

  // SHARED COMPARATORS
  // Each gives a < b + c on signed operands. Chaining stage 2: G < dr,
  // G < dq, dr < span and dq < span. Wavefront: p_len < h of M, I1, D1 and
  // I2, read from the source bank with the + 1 of M and D1 as c.
  wire signed [POS_W-1:0] cmp_a                                          [0:3];
  wire signed [POS_W-1:0] cmp_b                                          [0:3];
  wire        [      3:0] cmp_c;
  wire        [      3:0] cmp_lt;
  wire        [      3:0] cmp_chain;

  wire        [POS_W-1:0] p_len_wide = {{(POS_W - LEN_W) {1'b0}}, p_len};

  assign cmp_chain = own_chain[HSL_PE_OWN_CMP+:4];

  assign cmp_a[0]  = cmp_chain[0] ? {2'b0, max_gap} : p_len_wide;
  assign cmp_b[0]  = cmp_chain[0] ? {dr1[16], dr1} : {{2{src_mis[OFF_W-1]}}, src_mis};
  assign cmp_c[0]  = !cmp_chain[0];
  assign cmp_a[1]  = cmp_chain[1] ? {2'b0, max_gap} : p_len_wide;
  assign cmp_b[1]  = cmp_chain[1] ? {2'b0, dq1} : {{2{src_ins1[OFF_W-1]}}, src_ins1};
  assign cmp_c[1]  = 1'b0;
  assign cmp_a[2]  = cmp_chain[2] ? {dr1[16], dr1} : p_len_wide;
  assign cmp_b[2]  = cmp_chain[2] ? {10'd0, cur_span} : {{2{src_del1[OFF_W-1]}}, src_del1};
  assign cmp_c[2]  = !cmp_chain[2];
  assign cmp_a[3]  = cmp_chain[3] ? {2'b0, dq1} : p_len_wide;
  assign cmp_b[3]  = cmp_chain[3] ? {10'd0, cur_span} : {{2{src_ins2[OFF_W-1]}}, src_ins2};
  assign cmp_c[3]  = 1'b0;

  generate
    for (op = 0; op < 4; op = op + 1) begin : g_cmp
      assign cmp_lt[op] = cmp_a[op] < cmp_b[op] + $signed({{(POS_W - 1) {1'b0}}, cmp_c[op]});
    end
  endgenerate

  // WAVEFRONT BOUNDS
  // An offset is kept only if both its path and query positions fall inside
  // the item. Every test reads the source bank, the diagonal and the lengths
  // directly, with the + 1 of M, D1 and D2 folded into the compare, so the
  // candidate incrementers and the query subtractors feed only the data
  // selects. The upper path bound of M, I1, D1 and I2 comes from the shared
  // comparators.
  wire signed [POS_W-1:0] q_len_wide = {{(POS_W - LEN_W) {1'b0}}, q_len};
  wire signed [POS_W-1:0] diag_wide = {{(POS_W - DIAG_W) {diag[DIAG_W-1]}}, diag};
  wire signed [POS_W-1:0] mis_v = sub_y[0][POS_W-1:0];
  wire signed [POS_W-1:0] ins1_v = sub_y[1][POS_W-1:0];
  wire signed [POS_W-1:0] del1_v = sub_y[2][POS_W-1:0];
  wire signed [POS_W-1:0] ins2_v = sub_y[3][POS_W-1:0];
  wire signed [POS_W-1:0] del2_v = sub_y[4][POS_W-1:0];

  function in_bounds;
    input signed [OFF_W-1:0] source;
    input step;  // the candidate is source + 1
    input past_path;
    input signed [POS_W-1:0] low;
    input signed [POS_W-1:0] length;
    reg signed [POS_W-1:0] wide;
    reg signed [POS_W-1:0] plus;
    begin
      wide = {{2{source[OFF_W-1]}}, source};
      plus = {{(POS_W - 1) {1'b0}}, step};
      if (wide + plus < 0 || past_path || wide + plus < low || wide + plus - low > length) begin
        in_bounds = 1'b0;
      end else begin
        in_bounds = 1'b1;
      end
    end
  endfunction

  wire del2_past = $signed(p_len_wide) < $signed({{2{src_del2[OFF_W-1]}}, src_del2}) + 18'sd1;
  wire mis_in = in_bounds(src_mis, 1'b1, cmp_lt[0], diag_wide, q_len_wide);
  wire ins1_in = in_bounds(src_ins1, 1'b0, cmp_lt[1], diag_wide, q_len_wide);
  wire del1_in = in_bounds(src_del1, 1'b1, cmp_lt[2], diag_wide, q_len_wide);
  wire ins2_in = in_bounds(src_ins2, 1'b0, cmp_lt[3], diag_wide, q_len_wide);
  wire del2_in = in_bounds(src_del2, 1'b1, del2_past, diag_wide, q_len_wide);
  wire signed [OFF_W-1:0] mis_ok = mis_in ? mis_raw : NULL_OFFSET;
  wire signed [OFF_W-1:0] ins1_ok = ins1_in ? ins1_raw : NULL_OFFSET;
  wire signed [OFF_W-1:0] del1_ok = del1_in ? del1_raw : NULL_OFFSET;
  wire signed [OFF_W-1:0] ins2_ok = ins2_in ? ins2_raw : NULL_OFFSET;
  wire signed [OFF_W-1:0] del2_ok = del2_in ? del2_raw : NULL_OFFSET;

  // CANDIDATE ORDER
  // A kept offset is at least 0 and the null offset is negative, so a > b of
  // two bounded offsets follows from the raw compare and the two bound bits.
  // The raw compares of every pair that can meet run on the sources, with
  // the + 1 of M, D1 and D2 cancelled where both sides have it, and the
  // max-selectors below only steer.
  function above;
    input a_in;
    input b_in;
    input raw_greater;
    begin
      above = a_in && (!b_in || raw_greater);
    end
  endfunction

  wire signed [OFF_W:0] mis_wide = {src_mis[OFF_W-1], src_mis};
  wire signed [OFF_W:0] ins1_wide = {src_ins1[OFF_W-1], src_ins1};
  wire signed [OFF_W:0] del1_wide = {src_del1[OFF_W-1], src_del1};
  wire signed [OFF_W:0] ins2_wide = {src_ins2[OFF_W-1], src_ins2};
  wire signed [OFF_W:0] del2_wide = {src_del2[OFF_W-1], src_del2};
  wire signed [OFF_W:0] one_wide = 1;

  wire del1_over_ins1 = above(del1_in, ins1_in, del1_wide >= ins1_wide);
  wire del2_over_ins2 = above(del2_in, ins2_in, del2_wide >= ins2_wide);
  wire ins2_over_ins1 = above(ins2_in, ins1_in, ins2_wide > ins1_wide);
  wire ins2_over_del1 = above(ins2_in, del1_in, ins2_wide > del1_wide + one_wide);
  wire del2_over_ins1 = above(del2_in, ins1_in, del2_wide >= ins1_wide);
  wire del2_over_del1 = above(del2_in, del1_in, del2_wide > del1_wide);
  wire ins1_over_mis = above(ins1_in, mis_in, ins1_wide > mis_wide + one_wide);
  wire del1_over_mis = above(del1_in, mis_in, del1_wide > mis_wide);
  wire ins2_over_mis = above(ins2_in, mis_in, ins2_wide > mis_wide + one_wide);
  wire del2_over_mis = above(del2_in, mis_in, del2_wide > mis_wide);

  wire gap1_del = del1_over_ins1;
  wire gap2_del = del2_over_ins2;
  wire gap2_wins = gap2_del ? (gap1_del ? del2_over_del1 : del2_over_ins1) :
      (gap1_del ? ins2_over_del1 : ins2_over_ins1);
  wire best_gap = gap2_wins ? (gap2_del ? del2_over_mis : ins2_over_mis) :
      (gap1_del ? del1_over_mis : ins1_over_mis);

  // SHARED MAX-SELECTORS
  // Chaining stage 2 picks min(dr, span), min(dq, span) and then one of the
  // two. The wavefront picks I1 or D1, I2 or D2, and then gap 1 or gap 2,
  // with its query position riding along. Chaining reads only the low byte
  // of the first two, so only that byte has an operand select, and the third
  // needs none because its select is swapped instead.
  wire [POS_W+OFF_W-1:0] sel_a[0:2];
  wire [POS_W+OFF_W-1:0] sel_b[0:2];
  wire [POS_W+OFF_W-1:0] sel_y[0:2];
  wire [2:0] sel_take_a;
  wire max_chain = own_chain[HSL_PE_OWN_MAX];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [17:0] dr_minus_dq;  // bit 16 is never needed
  /* verilator lint_on UNUSEDSIGNAL */

  assign dr_minus_dq = sub_y[2][17:0];

  assign sel_a[0] = {
    del1_v, del1_ok[OFF_W-1:HSL_SPAN_W], max_chain ? dr1[HSL_SPAN_W-1:0] : del1_ok[HSL_SPAN_W-1:0]
  };
  assign sel_b[0] = {
    ins1_v, ins1_ok[OFF_W-1:HSL_SPAN_W], max_chain ? cur_span : ins1_ok[HSL_SPAN_W-1:0]
  };
  assign sel_take_a[0] = max_chain ? cmp_lt[2] : gap1_del;
  assign sel_a[1] = {
    del2_v, del2_ok[OFF_W-1:HSL_SPAN_W], max_chain ? dq1[HSL_SPAN_W-1:0] : del2_ok[HSL_SPAN_W-1:0]
  };
  assign sel_b[1] = {
    ins2_v, ins2_ok[OFF_W-1:HSL_SPAN_W], max_chain ? cur_span : ins2_ok[HSL_SPAN_W-1:0]
  };
  assign sel_take_a[1] = max_chain ? cmp_lt[3] : gap2_del;
  assign sel_a[2] = sel_y[0];
  assign sel_b[2] = sel_y[1];
  assign sel_take_a[2] = max_chain ? dr_minus_dq[17] : !gap2_wins;

  generate
    for (op = 0; op < 3; op = op + 1) begin : g_sel
      assign sel_y[op] = sel_take_a[op] ? sel_a[op] : sel_b[op];
    end
  endgenerate

  // MATCH COMPONENT
  wire signed [OFF_W-1:0] gap_best = sel_y[2][OFF_W-1:0];
  wire signed [POS_W-1:0] gap_best_v = sel_y[2][OFF_W+:POS_W];
  wire signed [OFF_W-1:0] m_best = best_gap ? gap_best : mis_ok;
  wire signed [POS_W-1:0] m_best_v = best_gap ? gap_best_v : mis_v;
  wire lane_live = lane_on && !origin;

  wire signed [OFF_W-1:0] pe_m = !lane_on ? NULL_OFFSET : origin ? {OFF_W{1'b0}} : m_best;
  wire signed [POS_W-1:0] pe_v = origin ? {POS_W{1'b0}} : m_best_v;
  wire signed [OFF_W-1:0] pe_ins1 = lane_live ? ins1_ok : NULL_OFFSET;
  wire signed [OFF_W-1:0] pe_del1 = lane_live ? del1_ok : NULL_OFFSET;
  wire signed [OFF_W-1:0] pe_ins2 = lane_live ? ins2_ok : NULL_OFFSET;
  wire signed [OFF_W-1:0] pe_del2 = lane_live ? del2_ok : NULL_OFFSET;

  // The run of a finished diagonal lands one cycle after its last compare.
  wire signed [OFF_W-1:0] m_next = fix ? fix_offset : lane_q[HSL_PE_LANE_M_LSB+:OFF_W];

  // CHAINING STAGE 1: DIFFERENCES
  // Only a query distance in [0, 65535] can pass the gap test, so the upper
  // halves are compared for equal or one above instead of subtracted.
  wire [16:0] dq_low = sub_y[1][16:0];
  wire dq_fits = dq_low[16] ? one_above(
      cur_q_end[31:16], pred[HSL_PE_PRED_Q_END_LSB+16+:16]
  ) : (cur_q_end[31:16] == pred[HSL_PE_PRED_Q_END_LSB+16+:16]);
  wire [34:0] stage1 = {
    dq_low[15:0], dq_fits, cur_gc ? {1'b0, gc_distance} : sub_y[0][16:0], cur_gc
  };

  // CHAINING STAGE 2: MINIMUM AND DISTANCE
  // Both differences lie in [1, G] when the predecessor is valid, so 17 bits
  // of each are enough for |dr - dq|.
  wire positive = (dr1 > 17'sd0) && dq_fits1 && (dq1 != 16'd0);
  wire in_gap = !cmp_lt[0] && !cmp_lt[1];
  wire [15:0] distance = gc1 ? dr1[15:0] : (dr_minus_dq[17] ? sub_y[3][15:0] : dr_minus_dq[15:0]);
  wire [24:0] stage2 = {sel_y[2][7:0], distance, gc1};

  // CHAINING STAGE 3: GAMMA TIMES D AND LEADING ONE
  // The product is formed as two 16 by 8 halves that stage 4 adds.
  wire [16:0] log_input = inc_out;
  reg [4:0] exponent;
  integer bit_index;

  always @(*) begin
    exponent = 5'd0;
    for (bit_index = 1; bit_index < 17; bit_index = bit_index + 1) begin
      if (log_input[bit_index]) exponent = bit_index[4:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] normalized = log_input << (5'd16 - exponent);  // the leading one and the bits below m
  /* verilator lint_on UNUSEDSIGNAL */
  wire [23:0] product_low = gamma * distance2[7:0];
  wire [23:0] product_high = gamma * distance2[15:8];
  wire [67:0] stage3 = {match2, normalized[15:10], exponent, product_high, product_low, gc2};

  // CHAINING STAGE 4: LOG TABLE AND PENALTY SUM
  wire [ 4:0] fraction = (exponent3 >= 5'd7) ? LOG_MIDPOINT[mantissa3*5+:5] : LOG_EXACT[mantissa3*5+:5];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] penalty = {product_high3, 8'b0} + {8'b0, product_low3} + {16'b0, exponent3, 11'b0} +
      {20'b0, fraction, 7'b0} + ROUND_HALF;  // the rounding drops the low byte
  /* verilator lint_on UNUSEDSIGNAL */
  wire [47:0] stage4 = {gc3 ? gc_base : {12'b0, match3, 4'b0}, penalty[31:8]};

  // CHAINING STAGE 5: SUM
  wire [25:0] stage5 = sub_y[4][25:0];

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
      valid1_q    <= 1'b0;
      valid2_q    <= 1'b0;
      valid3_q    <= 1'b0;
      valid4_q    <= 1'b0;
      valid5_q    <= 1'b0;
    end else begin
      if (clear) begin
        win_valid_q <= 1'b0;
      end else if (shift) begin
        win_valid_q <= shift_in_valid;
      end
      if (advance && chain_sel) begin
        valid1_q <= op_valid && (cur_gc ? gc_valid : (pred_valid && (pred[HSL_PE_PRED_VERTEX_LSB+:16] == cur_vertex)));
        valid2_q <= valid1_q && (gc1 || (positive && in_gap));
        valid3_q <= valid2_q;
        valid4_q <= valid3_q;
        valid5_q <= valid4_q;
      end
    end
  end

  // SOURCE BANK
  // In chaining mode it is the window entry, which moves on with the shift.
  always @(posedge clk) begin
    if (own_chain[HSL_PE_OWN_SRC] && shift) begin
      src_q[63:0] <= shift_in_pred;
    end else if (!own_chain[HSL_PE_OWN_SRC] && src_load) begin
      src_q <= {src_origin, src_lane_on, src_diag, del2_src, ins2_src, del1_src, ins1_src, mis_src};
    end
  end

  // LANE AND WRITE BANKS
  always @(posedge clk) begin
    if (own_chain[HSL_PE_OWN_LANE]) begin
      if (advance) begin
        lane_q <= {4'b0, stage4, stage2, stage1};
      end
    end else if (compute) begin
      lane_q <= {pe_v, diag, pe_del2, pe_ins2, pe_del1, pe_ins1, pe_m};
    end else if (extend) begin
      lane_q[HSL_PE_LANE_M_LSB+:OFF_W] <= m_next;
    end
  end

  always @(posedge clk) begin
    if (own_chain[HSL_PE_OWN_WBUF]) begin
      if (advance) begin
        wbuf_q <= {stage5, stage3};
      end
    end else begin
      if (finish) begin
        wbuf_q <= {
          lane_q[HSL_PE_LANE_DIAG_LSB+:DIAG_W],
          lane_q[HSL_PE_LANE_DEL2_LSB+:OFF_W],
          lane_q[HSL_PE_LANE_INS2_LSB+:OFF_W],
          lane_q[HSL_PE_LANE_DEL1_LSB+:OFF_W],
          lane_q[HSL_PE_LANE_INS1_LSB+:OFF_W],
          m_next
        };
      end
    end
  end

  // OUTPUTS
  assign score_valid = valid5_q;
  assign score = wbuf_q[HSL_PE_S5_SCORE_LSB+:26];

  assign lane_m = lane_q[HSL_PE_LANE_M_LSB+:OFF_W];
  assign lane_query = lane_q[HSL_PE_LANE_QUERY_LSB+:POS_W];
  assign wbuf_m = wbuf_q[HSL_PE_LANE_M_LSB+:OFF_W];
  assign wbuf_ins1 = wbuf_q[HSL_PE_LANE_INS1_LSB+:OFF_W];
  assign wbuf_del1 = wbuf_q[HSL_PE_LANE_DEL1_LSB+:OFF_W];
  assign wbuf_ins2 = wbuf_q[HSL_PE_LANE_INS2_LSB+:OFF_W];
  assign wbuf_del2 = wbuf_q[HSL_PE_LANE_DEL2_LSB+:OFF_W];
  assign wbuf_diag = wbuf_q[HSL_PE_WBUF_DIAG_LSB+:DIAG_W];

endmodule

// Range candidate lane: the answer of the range query scored against the anchor.
module hsl_pea_chain_range (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         advance,
    input  wire [ 15:0] gamma,
    input  wire [ 15:0] max_gap,
    // RANGE ANSWERS
    input  wire         res_valid,
    input  wire         res_found,
    input  wire [ 11:0] res_index,
    input  wire [ 23:0] res_score,
    input  wire [120:0] res_state,
    // ANCHOR ENTERING THE LANE AND ITS SPAN ONE STAGE LATER
    input  wire         take,
    input  wire [ 15:0] cur_vertex,
    input  wire [ 15:0] cur_r_end,
    input  wire [ 31:0] cur_q_end,
    input  wire [  7:0] cur_span,
    // CANDIDATE SIX STAGES LATER
    output wire         cand_valid,
    output wire [ 23:0] cand_score,
    output wire [ 11:0] cand_pred,
    output wire [ 72:0] cand_state
);

  `include "hsl_if.vh"

  localparam integer RES_W = 1 + 12 + 24 + HSL_AST_W;
  localparam integer RES_DEPTH = 16;
  localparam integer CARRY_W = 12 + 24 + 73;  // index, score, chain state
  localparam integer LANE_STAGES = 5;

  genvar stage;

  // ANSWER FIFO
  // Answers wait here because the pipeline may stop while the range tree
  // keeps its fixed latency. At most 15 answers are outstanding, one per
  // anchor between the query and this lane, so 16 entries never fill.
  wire                 fifo_valid;
  wire [    RES_W-1:0] fifo_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 fifo_in_ready;  // observed by the bound checker
  wire [          4:0] fifo_count;
  wire [HSL_AST_W-1:0] fifo_state;  // r_end and q_end feed the PE
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 found;

  hsl_fifo #(
      .WIDTH(RES_W),
      .DEPTH(RES_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (res_valid),
      .in_ready (fifo_in_ready),
      .in_data  ({res_found, res_index, res_score, res_state}),
      .out_valid(fifo_valid),
      .out_ready(take),
      .out_data (fifo_word),
      .count    (fifo_count)
  );

  assign fifo_state = fifo_word[HSL_AST_W-1:0];
  assign found = fifo_valid && fifo_word[RES_W-1];

  // LANE
  wire               lane_valid;
  wire signed [25:0] lane_score;

  // The range candidate is scored by a PE of its own, which takes its
  // predecessor straight from the load port. Its wavefront side is unused.
  /* verilator lint_off PINCONNECTEMPTY */
  hsl_pea_pe #(
      .DIRECT_GROUP(1)
  ) u_pe (
      .clk(clk),
      .rst_n(rst_n),
      .row_own(1'b0),
      .advance(advance),
      .op_valid(1'b1),
      .shift(1'b0),
      .clear(1'b0),
      .group(1'b1),
      .gamma(gamma),
      .max_gap(max_gap),
      .cur_gc(1'b0),
      .cur_vertex(cur_vertex),
      .cur_r_end(cur_r_end),
      .cur_q_end(cur_q_end),
      .cur_span(cur_span),
      .gc_base(24'd0),
      .gc_valid(1'b0),
      .gc_distance(16'd0),
      .shift_in_valid(1'b0),
      .shift_in_pred(64'd0),
      .shift_out_valid(),
      .shift_out_pred(),
      .load(take),
      .load_valid(found),
      .load_pred({
        fifo_state[HSL_AST_Q_END_LSB+:32], fifo_state[HSL_AST_R_END_LSB+:16], cur_vertex
      }),
      .score_valid(lane_valid),
      .score(lane_score),
      .chain_busy(),
      .src_load(1'b0),
      .mis_src(16'sd0),
      .ins1_src(16'sd0),
      .del1_src(16'sd0),
      .ins2_src(16'sd0),
      .del2_src(16'sd0),
      .src_diag(14'sd0),
      .src_lane_on(1'b0),
      .src_origin(1'b0),
      .q_len(12'd0),
      .p_len(12'd0),
      .compute(1'b0),
      .extend(1'b0),
      .fix(1'b0),
      .fix_offset(16'sd0),
      .finish(1'b0),
      .lane_m(),
      .lane_query(),
      .wbuf_m(),
      .wbuf_ins1(),
      .wbuf_del1(),
      .wbuf_ins2(),
      .wbuf_del2(),
      .wbuf_diag()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The range always lies on the anchor's vertex, so the vertex check passes
  // by construction and only the position rules can reject the candidate.
  reg [CARRY_W-1:0] carry_q[1:LANE_STAGES];

  generate
    for (stage = 1; stage <= LANE_STAGES; stage = stage + 1) begin : g_carry
      always @(posedge clk) begin
        if (advance) begin
          if (stage == 1)
            carry_q[stage] <= {fifo_word[RES_W-2-:36], fifo_state[HSL_AST_CHAIN_START_LSB+:73]};
          else carry_q[stage] <= carry_q[stage-1];
        end
      end
    end
  endgenerate

  // SUM
  wire               nonnegative;
  wire [       23:0] sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               wins;  // nothing is held here, only the sum is used
  /* verilator lint_on UNUSEDSIGNAL */
  reg                cand_valid_q;
  reg  [CARRY_W-1:0] cand_q;

  hsl_pea_chain_acs u_sum (
      .held       (24'd0),
      .strict     (1'b0),
      .pred_score (carry_q[LANE_STAGES][73+:24]),
      .link_score (lane_score),
      .wins       (wins),
      .nonnegative(nonnegative),
      .sum        (sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else if (advance) begin
      cand_valid_q <= lane_valid && nonnegative;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      cand_q <= {carry_q[LANE_STAGES][CARRY_W-1-:12], sum, carry_q[LANE_STAGES][72:0]};
    end
  end

  assign cand_valid = cand_valid_q;
  assign cand_pred  = cand_q[CARRY_W-1-:12];
  assign cand_score = cand_q[73+:24];
  assign cand_state = cand_q[72:0];

endmodule

// Far window candidates: predecessor sums, the maximum tree and the winner's chain state.
module hsl_pea_chain_far #(
    parameter integer FAR    = 32,
    parameter integer LEVELS = 5,   // log2 of FAR rounded up
    parameter integer NEAR   = 16,
    parameter integer DELAY  = 8
) (
    clk,
    rst_n,
    advance,
    lane_valid,
    lane_score,
    hist_score,
    pick_state,
    pick_index,
    best_valid,
    best_score,
    best_pred,
    best_state
);

  `include "hsl_defs.vh"
  `include "hsl_pea_bank.vh"
  `include "hsl_chain.vh"

  input wire clk;
  input wire rst_n;
  input wire advance;

  // STAGE 5: PE scores
  input wire [FAR-1:0] lane_valid;
  input wire [FAR*HSL_PE_SCORE_W-1:0] lane_score;

  // ONE ADVANCE LATER: predecessor scores
  input wire [FAR*HSL_SCORE_W-1:0] hist_score;

  // TREE ROOT STAGE: chain states and the anchor's index
  input wire [FAR*HSL_CHN_CST_W-1:0] pick_state;
  input wire [HSL_ANCHOR_IDX_W-1:0] pick_index;

  // RESULT AFTER DELAY MORE STAGES
  output wire best_valid;
  output wire [HSL_SCORE_W-1:0] best_score;
  output wire [HSL_ANCHOR_IDX_W-1:0] best_pred;
  output wire [HSL_CHN_CST_W-1:0] best_state;

  localparam integer TAG_W = LEVELS;
  localparam integer BEST_W = 24 + 12 + 73;
  localparam [23:0] SCORE_MAX = 24'h7F_FFFF;

  genvar lane;
  genvar stage;

  // LANE SCORES
  // The PE scores are registered before the leaf sums, so that a leaf sum
  // starts from a register of this unit and not from the array's stage 5.
  reg [               FAR-1:0] lane_valid_q;
  reg [FAR*HSL_PE_SCORE_W-1:0] lane_score_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= {FAR{1'b0}};
    end else if (advance) begin
      lane_valid_q <= lane_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      lane_score_q <= lane_score;
    end
  end

  // LEAF SUMS
  // Far PE q scores the predecessor NEAR + 1 + q places ahead. The raw sum is
  // registered before the clamp and the sign test. Its upper half is formed
  // for both carries beside the lower half and picked by the lower carry,
  // because one carry chain through all 27 bits from the history registers
  // leaves too little of the cycle in the large build.
  localparam integer LOW_W = 12;
  localparam integer HIGH_W = 27 - LOW_W;

  reg  [   FAR-1:0] sum_valid_q;
  reg  [FAR*27-1:0] sum_q;
  reg  [   FAR-1:0] leaf_valid_q;
  reg  [FAR*24-1:0] leaf_score_q;

  generate
    for (lane = 0; lane < FAR; lane = lane + 1) begin : g_leaf
      wire        [      26:0] pred;
      wire        [      26:0] link;
      wire        [   LOW_W:0] low;
      wire        [HIGH_W-1:0] high;
      wire        [HIGH_W-1:0] high_carry;
      wire        [      26:0] sum;
      wire signed [      26:0] held_sum;
      wire                     over;

      assign pred = {3'b0, hist_score[lane*24+:24]};
      assign link = {lane_score_q[lane*26+25], lane_score_q[lane*26+:26]};
      assign low = {1'b0, pred[LOW_W-1:0]} + {1'b0, link[LOW_W-1:0]};
      assign high = pred[26:LOW_W] + link[26:LOW_W];
      assign high_carry = pred[26:LOW_W] + link[26:LOW_W] + {{(HIGH_W - 1) {1'b0}}, 1'b1};
      assign sum = {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};
      assign held_sum = sum_q[lane*27+:27];
      assign over = held_sum > $signed({3'b0, SCORE_MAX});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_valid_q[lane]  <= 1'b0;
          leaf_valid_q[lane] <= 1'b0;
        end else if (advance) begin
          sum_valid_q[lane]  <= lane_valid_q[lane];
          leaf_valid_q[lane] <= sum_valid_q[lane] && !held_sum[26];
        end
      end

      always @(posedge clk) begin
        if (advance) begin
          sum_q[lane*27+:27]        <= sum;
          leaf_score_q[lane*24+:24] <= over ? SCORE_MAX : held_sum[23:0];
        end
      end
    end
  endgenerate

  // TREE
  wire             tree_valid;
  wire [     23:0] tree_score;
  wire [TAG_W-1:0] tree_tag;

  hsl_pea_chain_tree #(
      .LEAVES(FAR),
      .LEVELS(LEVELS),
      .TAG_W (TAG_W)
  ) u_tree (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance),
      .leaf_valid(leaf_valid_q),
      .leaf_score(leaf_score_q),
      .best_valid(tree_valid),
      .best_score(tree_score),
      .best_tag  (tree_tag)
  );

  // WINNER STATE
  wire [      72:0] padded_state[0:(1<<TAG_W)-1];
  wire [      11:0] tag_index;
  wire [      11:0] pred;
  reg               best_valid_q[       1:DELAY];
  reg  [BEST_W-1:0] best_q      [       1:DELAY];

  generate
    for (lane = 0; lane < (1 << TAG_W); lane = lane + 1) begin : g_pick
      if (lane < FAR) begin : g_used
        assign padded_state[lane] = pick_state[lane*73+:73];
      end else begin : g_pad
        assign padded_state[lane] = 73'd0;
      end
    end
  endgenerate

  assign tag_index = {{(12 - TAG_W) {1'b0}}, tree_tag};
  assign pred = pick_index - (tag_index + NEAR[11:0] + 12'd1);

  generate
    for (stage = 1; stage <= DELAY; stage = stage + 1) begin : g_delay
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          best_valid_q[stage] <= 1'b0;
        end else if (advance) begin
          if (stage == 1) best_valid_q[stage] <= tree_valid;
          else best_valid_q[stage] <= best_valid_q[stage-1];
        end
      end

      always @(posedge clk) begin
        if (advance) begin
          if (stage == 1) best_q[stage] <= {padded_state[tree_tag], pred, tree_score};
          else best_q[stage] <= best_q[stage-1];
        end
      end
    end
  endgenerate

  assign best_valid = best_valid_q[DELAY];
  assign best_score = best_q[DELAY][23:0];
  assign best_pred  = best_q[DELAY][35:24];
  assign best_state = best_q[DELAY][BEST_W-1:36];

endmodule

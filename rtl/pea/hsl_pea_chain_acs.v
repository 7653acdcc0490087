// Carry-save compare of a held score against a predecessor sum, with saturation.
module hsl_pea_chain_acs (
    held,
    strict,
    pred_score,
    link_score,
    wins,
    nonnegative,
    sum
);

  `include "hsl_defs.vh"
  `include "hsl_pea_bank.vh"

  input wire [HSL_SCORE_W-1:0] held;
  input wire strict;
  input wire [HSL_SCORE_W-1:0] pred_score;
  input wire [HSL_PE_SCORE_W-1:0] link_score;
  output wire wins;
  output wire nonnegative;
  output wire [HSL_SCORE_W-1:0] sum;

  localparam integer W = 27;
  localparam [23:0] SCORE_MAX = 24'h7F_FFFF;

  // held - pred_score - link_score is formed as held + ~pred_score +
  // ~link_score + 2, compressed to two rows so that one carry chain gives its
  // sign. The candidate wins a tie unless strict is set.
  wire [W-1:0] row_held;
  wire [W-1:0] row_score;
  wire [W-1:0] row_link;
  wire [W-1:0] row_sum;
  wire [W-1:0] row_carry;
  wire [W-1:0] difference;

  assign row_held = {3'b0, held};
  assign row_score = ~{3'b0, pred_score};
  assign row_link = ~{link_score[25], link_score};
  assign row_sum = row_held ^ row_score ^ row_link;
  assign row_carry = {
    (row_held[W-2:0] & row_score[W-2:0]) | (row_held[W-2:0] & row_link[W-2:0]) |
      (row_score[W-2:0] & row_link[W-2:0]),
    1'b1
  };
  assign difference = row_sum + row_carry + {{(W - 1) {1'b0}}, strict};
  assign wins = difference[W-1];

  // CANDIDATE SUM
  wire signed [W-1:0] candidate;

  assign candidate = $signed({3'b0, pred_score}) + $signed({link_score[25], link_score});
  assign nonnegative = !candidate[W-1];
  assign sum = (candidate > $signed({3'b0, SCORE_MAX})) ? SCORE_MAX : candidate[23:0];

endmodule

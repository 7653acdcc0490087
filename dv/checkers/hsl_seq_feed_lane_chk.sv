// Bound assertions for one feeder lane of hsl_seq.
module hsl_seq_feed_lane_chk (
    input logic clk,
    input logic rst_n,
    input logic align_valid_q,
    input logic push
);

  // RESET
  // The alignment stage holds no word in reset, so nothing is pushed. The
  // first edge is skipped, because flops that start from random values see
  // no falling reset edge.
  a_align_empty_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !align_valid_q);

  a_no_push_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !push);

endmodule

bind hsl_seq_feed_lane hsl_seq_feed_lane_chk u_hsl_seq_feed_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .align_valid_q(align_valid_q),
    .push         (push)
);

// Bound assertions on the order of execute operations of hsl_seq.
module hsl_seq_order_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [251:0] seq_xcmd,
    input logic         seq_gpf_cmd_valid,
    input logic         gpf_seq_cmd_ready,
    input logic         gpf_seq_done_valid,
    input logic         seq_gpf_done_ready,
    input logic         seq_flt_cmd_valid,
    input logic         flt_seq_cmd_ready
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  // SEARCHES BEFORE EDIT DISTANCE
  // Every path finder command is answered once, so the count of commands not yet
  // answered is the number of tiles whose searches may still run.
  int   searches_q;
  logic gpf_cmd;
  logic gpf_done;
  logic edit_cmd;

  assign gpf_cmd = seq_gpf_cmd_valid && gpf_seq_cmd_ready;
  assign gpf_done = gpf_seq_done_valid && seq_gpf_done_ready;
  assign edit_cmd = seq_flt_cmd_valid && flt_seq_cmd_ready
      && seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] == HSL_OP_EDIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) searches_q <= 0;
    else searches_q <= searches_q + int'(gpf_cmd) - int'(gpf_done);
  end

  a_searches_done_before_edit :
  assert property (@(posedge clk) disable iff (!rst_n) edit_cmd |-> searches_q == 0 && !gpf_cmd);

  a_done_follows_command :
  assert property (@(posedge clk) disable iff (!rst_n) gpf_done |-> searches_q > 0);

  c_edit_after_search :
  cover property (@(posedge clk) disable iff (!rst_n) edit_cmd);

endmodule

bind hsl_seq hsl_seq_order_chk u_hsl_seq_order_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_xcmd          (seq_xcmd),
    .seq_gpf_cmd_valid (seq_gpf_cmd_valid),
    .gpf_seq_cmd_ready (gpf_seq_cmd_ready),
    .gpf_seq_done_valid(gpf_seq_done_valid),
    .seq_gpf_done_ready(seq_gpf_done_ready),
    .seq_flt_cmd_valid (seq_flt_cmd_valid),
    .flt_seq_cmd_ready (flt_seq_cmd_ready)
);

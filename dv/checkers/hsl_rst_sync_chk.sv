// Bound assertions for hsl_rst_sync.
module hsl_rst_sync_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_in_n,
    input logic rst_out_n
);

  initial begin
    assert (STAGES >= 2)
    else $error("hsl_rst_sync: STAGES %0d is below 2", STAGES);
  end

  a_follows_assert :
  assert property (@(posedge clk) !rst_in_n |-> !rst_out_n);

  a_release_delay :
  assert property (@(posedge clk) $rose(rst_out_n) |-> $past(rst_in_n, STAGES));

  // Checked one time unit after the falling input edge too, because the
  // output must assert without waiting for a clock.
  always @(negedge rst_in_n) begin
    #1;
    a_async_assert : assert (rst_out_n === 1'b0 || rst_in_n !== 1'b0);
  end

endmodule

bind hsl_rst_sync hsl_rst_sync_chk #(
    .STAGES(STAGES)
) u_hsl_rst_sync_chk (
    .clk      (clk),
    .rst_in_n (rst_in_n),
    .rst_out_n(rst_out_n)
);

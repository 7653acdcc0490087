// Bound assertions for hsl_prf.
module hsl_prf_chk #(
    parameter int ROWS = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 5:0] cmd_prf_index,
    input logic [63:0] prf_cmd_value,
    input logic        cmd_prf_clear,
    input logic        cmd_prf_freeze
);

  // Indices without a counter.
  function automatic bit unused_index(logic [5:0] index);
    return (index >= 10 && index < 16) || (index >= 16 + ROWS && index < 32) || index >= 48;
  endfunction

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(prf_cmd_value));

  a_unused_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) unused_index(
      cmd_prf_index
  ) |=> prf_cmd_value == 64'd0);

  // A clear takes effect two cycles after the request, so a read of the cycle
  // counter issued then returns zero.
  a_clear_zeroes_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_prf_clear ##2 (cmd_prf_index == 6'd35) |=> prf_cmd_value == 64'd0);

  // A frozen counter reads the same on back-to-back reads.
  a_freeze_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_prf_freeze && $past(
      cmd_prf_freeze, 2
  ) && $past(
      cmd_prf_freeze
  ) && !$past(
      cmd_prf_clear, 2
  ) && !$past(
      cmd_prf_clear, 3
  ) && cmd_prf_index == $past(
      cmd_prf_index
  ) |=> prf_cmd_value == $past(
      prf_cmd_value
  ));

endmodule

bind hsl_prf hsl_prf_chk #(
    .ROWS(ROWS)
) u_hsl_prf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_prf_index (cmd_prf_index),
    .prf_cmd_value (prf_cmd_value),
    .cmd_prf_clear (cmd_prf_clear),
    .cmd_prf_freeze(cmd_prf_freeze)
);

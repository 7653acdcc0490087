// Row-cycles in which a row holds an alignment end that traceback does not take.

package hsl_tb_tbk_pkg;
  longint end_wait;  // summed over rows since time 0
endpackage

module hsl_tb_tbk_probe #(
    parameter int ROWS = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic [ROWS-1:0] pea_tbk_end_valid,
    input logic [ROWS-1:0] tbk_pea_end_ready
);
  always @(posedge clk)
    if (rst_n)
      hsl_tb_tbk_pkg::end_wait += $countones(pea_tbk_end_valid & ~tbk_pea_end_ready);
endmodule

bind hsl_tbk hsl_tb_tbk_probe #(
    .ROWS(ROWS)
) u_hsl_tb_tbk_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .pea_tbk_end_valid(pea_tbk_end_valid),
    .tbk_pea_end_ready(tbk_pea_end_ready)
);

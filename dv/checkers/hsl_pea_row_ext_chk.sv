// Bound assertions for the extension lanes of a PE row.
module hsl_pea_row_ext_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         done,
    input logic [ 11:0] fix,
    input logic [191:0] fix_offset
);

  // Bases past the end of a side, which may never have been written, are
  // masked before the run is formed, so no unknown reaches an offset.
  a_known_done :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(done));

  a_known_fix :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fix));

  for (genvar pe = 0; pe < 12; pe++) begin : g_pe
    a_known_offset :
    assert property (@(posedge clk) disable iff (!rst_n) fix[pe] |-> !$isunknown(
        fix_offset[pe*16+:16]
    ));
  end

endmodule

bind hsl_pea_row_ext hsl_pea_row_ext_chk u_hsl_pea_row_ext_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .done      (done),
    .fix       (fix),
    .fix_offset(fix_offset)
);

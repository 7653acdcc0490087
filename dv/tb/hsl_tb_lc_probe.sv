// Cycles of the anchor results and range queries of linear chaining at the array's ports.

package hsl_tb_lc_pkg;
  longint cycle;  // rising edges since time 0
  longint result_cycles[$];  // anchor result handshakes into hsl_flt
  longint query_cycles[$];  // range queries to hsl_rmq
  longint lc_events;  // anchors counted for counter 36

  // Rate of the measurement rule on entries first to first + count - 1 of a stream.
  function automatic real rate(input longint cycles[$], input int first, input int count,
                               output longint span);
    span = 0;
    if (count <= 0 || first + count > cycles.size()) return 0.0;
    span = cycles[first+count-1] - cycles[first] + 1;
    return real'(count) / real'(span);
  endfunction
endpackage

module hsl_tb_lc_probe (
    input logic clk,
    input logic rst_n,
    input logic pea_flt_anchor_valid,
    input logic flt_pea_anchor_ready,
    input logic pea_rmq_qry_valid,
    input logic pea_prf_lc_anchor
);
  always @(posedge clk) begin
    hsl_tb_lc_pkg::cycle++;
    if (rst_n) begin
      if (pea_flt_anchor_valid && flt_pea_anchor_ready)
        hsl_tb_lc_pkg::result_cycles.push_back(hsl_tb_lc_pkg::cycle);
      if (pea_rmq_qry_valid) hsl_tb_lc_pkg::query_cycles.push_back(hsl_tb_lc_pkg::cycle);
      if (pea_prf_lc_anchor) hsl_tb_lc_pkg::lc_events++;
    end
  end
endmodule

bind hsl_pea hsl_tb_lc_probe u_hsl_tb_lc_probe (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pea_flt_anchor_valid(pea_flt_anchor_valid),
    .flt_pea_anchor_ready(flt_pea_anchor_ready),
    .pea_rmq_qry_valid   (pea_rmq_qry_valid),
    .pea_prf_lc_anchor   (pea_prf_lc_anchor)
);

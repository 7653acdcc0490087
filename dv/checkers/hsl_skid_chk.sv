// Bound assertions for hsl_skid.
module hsl_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid_q
);

  // OCCUPANCY
  a_skid_needs_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid);

  a_ready_is_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == !skid_valid_q);

  a_empty_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !out_valid && in_ready);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid}));

  // HANDSHAKES
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  // COVERAGE
  c_skid_used :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid_q && out_ready);

endmodule

bind hsl_skid hsl_skid_chk #(
    .WIDTH(WIDTH)
) u_hsl_skid_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_data     (in_data),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .skid_valid_q(skid_valid_q)
);

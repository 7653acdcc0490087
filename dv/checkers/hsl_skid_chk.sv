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

  // ORDER
  // Every entry leaves once, in the order it came in.
  logic [WIDTH-1:0] expect_q   [$];
  logic [WIDTH-1:0] expect_head;
  int               expect_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q.delete();
    end else begin
      if (out_valid && out_ready && expect_q.size() != 0) begin
        void'(expect_q.pop_front());
      end
      if (in_valid && in_ready) begin
        expect_q.push_back(in_data);
      end
    end
  end

  always_comb begin
    expect_count = expect_q.size();
    expect_head  = (expect_q.size() != 0) ? expect_q[0] : '0;
  end

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) expect_count <= 2);

  a_ready_is_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (expect_count != 2));

  a_valid_is_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (expect_count != 0));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == expect_head);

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

// Bound assertions for hsl_fifo.
module hsl_fifo_chk #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 8,
    parameter int COUNT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  // PARAMETERS
  initial begin
    assert (DEPTH >= 2)
    else $error("hsl_fifo: DEPTH %0d is below 2", DEPTH);
  end

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count < DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != 0);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + ($past(
      in_valid && in_ready
  ) ? 1 : 0) - ($past(
      out_valid && out_ready
  ) ? 1 : 0));

  a_empty_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> count == 0 && !out_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid, count}));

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

  a_count_is_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == expect_count);

  a_valid_is_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (expect_count != 0));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == expect_head);

  // COVERAGE
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == DEPTH);

  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && out_valid && out_ready);

endmodule

bind hsl_fifo hsl_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_hsl_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

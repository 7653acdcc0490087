// Proof harness for hsl_arb_age: one grant, work conserving, bounded wait.
module arb_age_wait #(
    parameter integer N = 7
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         advance
);

  localparam integer WAIT_W = $clog2(N + 1);

  wire [N-1:0] grant;

  hsl_arb_age #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  // RESET ONCE
  reg started_q = 1'b0;
  reg live_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    live_q    <= started_q;
  end

  always @(*) begin
    assume (rst_n == started_q);
  end

  // WAIT COUNT
  // Grants to others while a requester holds its request.
  reg [WAIT_W-1:0] passed_q[0:N-1];

  integer i;

  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n || !req[i] || (advance && grant[i])) begin
        passed_q[i] <= {WAIT_W{1'b0}};
      end else if (advance) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (live_q) begin
      assert ((grant & (grant - 1'b1)) == {N{1'b0}});
      assert ((grant & ~req) == {N{1'b0}});
      assert (!(|req) || (|grant));
      for (i = 0; i < N; i = i + 1) begin
        assert (!req[i] || passed_q[i] <= N - 1);
        assert (!(req[i] && passed_q[i] == N - 1) || grant[i]);
      end
    end
  end

endmodule

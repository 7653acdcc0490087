// Bound assertions for hsl_arb_age.
module hsl_arb_age_chk #(
    parameter int N = 7
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  // PARAMETERS
  initial begin
    assert (N >= 2)
    else $error("hsl_arb_age: N %0d is below 2", N);
  end

  // GRANT
  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) |req |-> |grant);

  a_advance_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> |grant);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(grant));

  // BOUNDED WAIT
  // Grants to others while a requester holds its request. After N-1 of them
  // the requester must be the one granted.
  logic [N-1:0][$clog2(N+1)-1:0] passed_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) begin
          passed_over[i] <= '0;
        end else if (advance) begin
          passed_over[i] <= passed_over[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_wait
    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) req[i] |-> passed_over[i] <= N - 1);

    a_granted_when_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[i] && passed_over[i] == N - 1 |-> grant[i]);

    c_full_wait :
    cover property (@(posedge clk) disable iff (!rst_n)
        req[i] && passed_over[i] == N - 1 && advance);
  end

endmodule

bind hsl_arb_age hsl_arb_age_chk #(
    .N(N)
) u_hsl_arb_age_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);

// Bound assertions for hsl_rmq.
module hsl_rmq_chk #(
    parameter int WINDOW = 192
) (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         upd_valid,
    input logic [ 11:0] upd_index,
    input logic         qry_valid,
    input logic [ 11:0] qry_index,
    input logic [ 11:0] qry_first,
    input logic         res_valid,
    input logic         res_found,
    input logic [ 73:0] res_key
);

  localparam int LATENCY = 14;
  localparam int RING = 1024;

  // CHECKER STATE
  // Updates counted since the last clear or reset, and queries in flight.
  int upd_count;
  int qry_count;
  int in_flight;
  int qry_hi;
  int qry_lo;
  int now;
  int asked_at  [4096];

  always_ff @(posedge clk) begin
    now <= now + 1;
    if (qry_valid) asked_at[qry_index] <= now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_count <= 0;
      qry_count <= 0;
      in_flight <= 0;
    end else begin
      if (clear) upd_count <= 0;
      else if (upd_valid) upd_count <= upd_count + 1;
      if (clear) qry_count <= 0;
      else if (qry_valid) qry_count <= qry_count + 1;
      in_flight <= in_flight + int'(qry_valid && !clear) - int'(res_valid);
    end
  end

  always_comb begin
    qry_hi = int'(qry_index) - WINDOW - 1;
    qry_lo = int'(qry_first);
    if (int'(qry_index) - RING > qry_lo) qry_lo = int'(qry_index) - RING;
  end

  // UPDATE ORDER
  a_update_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid && !clear |-> int'(upd_index) == upd_count % 4096);

  // A leaf is overwritten only after every query that could still read it
  // has passed its last read.
  a_update_behind_queries :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid && !clear |-> upd_count < qry_count);

  a_update_after_own_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid && !clear |-> now - asked_at[upd_index] >= LATENCY);

  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !upd_valid && !qry_valid);

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> in_flight == 0);

  // WINDOW MARGIN
  // Every anchor of the range must have been updated in an earlier cycle.
  a_range_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      qry_valid && (qry_hi >= qry_lo) |-> upd_count > qry_hi);

  a_first_not_after_index :
  assert property (@(posedge clk) disable iff (!rst_n) qry_valid |-> qry_first <= qry_index);

  // FIXED LATENCY
  a_result_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) qry_valid && !clear |-> ##LATENCY res_valid);

  a_result_asked :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> in_flight > 0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({res_valid, res_found}));

  a_key_known :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && res_found |-> !$isunknown(
      res_key
  ));

  // COVERAGE
  c_found :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_found);

  c_wrapped_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      qry_valid && (qry_hi >= qry_lo) && ((qry_lo % RING) > (qry_hi % RING)));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) qry_valid && upd_valid ##1 qry_valid && upd_valid);

endmodule

bind hsl_rmq hsl_rmq_chk #(
    .WINDOW(WINDOW)
) u_hsl_rmq_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .upd_valid(upd_valid),
    .upd_index(upd_index),
    .qry_valid(qry_valid),
    .qry_index(qry_index),
    .qry_first(qry_first),
    .res_valid(res_valid),
    .res_found(res_found),
    .res_key  (res_key)
);

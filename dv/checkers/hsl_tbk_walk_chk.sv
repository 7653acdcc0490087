// Bound assertions for a traceback walker.
module hsl_tbk_walk_chk #(
    parameter int TBK_LAT = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       item_take,
    input logic [4:0] wk_state_q,
    input logic       wk_m_step,
    input logic [2:0] wk_issue_q,
    input logic       spad_req,
    input logic       spad_rvalid,
    input logic       free_valid,
    input logic       rd_pend,
    input logic [4:0] cand_pick,
    input logic       gap_ext,
    input logic       gap_open,
    input logic       stack_push_new,
    input logic [7:0] stack_depth
);

  localparam logic [4:0] WK_IDLE = 5'd0;
  localparam logic [4:0] WK_ISSUE = 5'd6;
  localparam logic [4:0] WK_TRAIL_DATA = 5'd2;
  localparam logic [4:0] WK_END_DATA = 5'd4;
  localparam logic [4:0] WK_PICK = 5'd9;
  localparam logic [4:0] WK_GAP_PICK = 5'd11;
  localparam logic [4:0] WK_FREE = 5'd18;

  // FREES
  // One walk per taken item, and a walk frees its words once, on leaving WK_FREE.
  logic [1:0] walks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walks_q <= 2'd0;
    end else begin
      walks_q <= walks_q + 2'(item_take) - 2'(wk_state_q == WK_FREE);
    end
  end

  a_one_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walks_q <= 2'd1);

  a_free_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> wk_state_q == WK_FREE && walks_q == 2'd1);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |=> !free_valid);

  // WALK
  a_read_served :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pend |-> spad_rvalid);

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) spad_req |-> ##TBK_LAT spad_rvalid);

  a_no_stray_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_rvalid |-> $past(spad_req, TBK_LAT));

  a_data_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_rvalid |-> rd_pend || wk_state_q == WK_TRAIL_DATA || wk_state_q == WK_END_DATA);

  // A walker takes its next item only with no read left in flight, so the
  // trailer of that item is the first word it gets back.
  logic [TBK_LAT-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[TBK_LAT-2:0], spad_req};
    end
  end

  a_idle_no_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      wk_state_q == WK_IDLE |-> !spad_req && flight_q == '0);

  a_m_source_found :
  assert property (@(posedge clk) disable iff (!rst_n) wk_state_q == WK_PICK |-> cand_pick != 5'd0);

  a_gap_source_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      wk_state_q == WK_GAP_PICK |-> gap_ext || gap_open);

  // STEP CYCLES
  // From the first issue of one step to that of the next: five or two
  // issues, the last read's wait for its word, two cycles of running
  // maximum, the maximum of an M step, the pick, and one more for the X of
  // an M step that ends on a mismatch.
  localparam int M_STEP_CYCLES = 8 + TBK_LAT;
  localparam int GAP_STEP_CYCLES = 4 + TBK_LAT;

  logic step_start;

  assign step_start = wk_state_q == WK_ISSUE && wk_issue_q == 3'd0;

  logic       step_open_q;
  logic       step_m_q;
  logic [5:0] step_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_open_q   <= 1'b0;
      step_m_q      <= 1'b0;
      step_cycles_q <= '0;
    end else if (step_start) begin
      step_open_q   <= 1'b1;
      step_m_q      <= wk_m_step;
      step_cycles_q <= 6'd1;
    end else if (wk_state_q == WK_IDLE) begin
      step_open_q <= 1'b0;
    end else if (step_cycles_q != 6'h3f) begin
      step_cycles_q <= step_cycles_q + 6'd1;
    end
  end

  a_step_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_start && step_open_q |->
      (step_m_q ? (step_cycles_q == 6'(M_STEP_CYCLES) || step_cycles_q == 6'(M_STEP_CYCLES + 1)) :
                  step_cycles_q == 6'(GAP_STEP_CYCLES)));

  // From the take of an item to its first step: the trailer read, the end
  // cell read that leaves in the cycle the trailer returns, and its wait.
  localparam int START_CYCLES = 2 * TBK_LAT + 4;

  logic [5:0] take_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_cycles_q <= '0;
    end else if (item_take) begin
      take_cycles_q <= 6'd1;
    end else if (take_cycles_q != 6'h3f) begin
      take_cycles_q <= take_cycles_q + 6'd1;
    end
  end

  a_start_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_start && !step_open_q |-> take_cycles_q == 6'(START_CYCLES));

  c_m_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_start && step_open_q && step_m_q);

  a_stack_room :
  assert property (@(posedge clk) disable iff (!rst_n) stack_push_new |-> stack_depth < 8'd128);

  c_gap_extend :
  cover property (@(posedge clk) disable iff (!rst_n) wk_state_q == WK_GAP_PICK && gap_ext);

endmodule

bind hsl_tbk_walk hsl_tbk_walk_chk #(
    .TBK_LAT(HSL_SPAD_TBK_LAT)
) u_hsl_tbk_walk_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .item_take     (item_take),
    .wk_state_q    (wk_state_q),
    .wk_m_step     (wk_m_step),
    .wk_issue_q    (wk_issue_q),
    .spad_req      (spad_req),
    .spad_rvalid   (spad_rvalid),
    .free_valid    (free_valid),
    .rd_pend       (rd_pend),
    .cand_pick     (cand_pick),
    .gap_ext       (gap_ext),
    .gap_open      (gap_open),
    .stack_push_new(u_runs.stack_write),
    .stack_depth   (u_runs.depth_q)
);

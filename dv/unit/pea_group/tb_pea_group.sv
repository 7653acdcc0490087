// Group scoring by the rescan lane's direct PEs, checked against equation 1 of the chaining reference.
`timescale 1ns / 1ps

`include "pea_chain_ref.svh"

module tb_pea_group;
  timeunit 1ns; timeprecision 1ps;
  import hsl_unit_pkg::*;

  `include "hsl_chain.vh"

  localparam int LANES = HSL_CHN_FAR_LANES;
  localparam int ANCHORS = 120;
  localparam int STAGES = 5;

  logic clk = 1'b0;
  always #0.87 clk = !clk;

  logic                            rst_n;
  logic                            op_valid;
  logic [                    15:0] gamma;
  logic [                    15:0] max_gap;
  logic [                    15:0] vertex;
  logic [                    15:0] r_end;
  logic [                    31:0] q_end;
  logic [                     7:0] span;
  logic [               LANES-1:0] direct_valid;
  logic [HSL_PE_PRED_W*LANES-1:0] direct_pred;
  logic [               LANES-1:0] score_valid;
  logic [HSL_PE_SCORE_W*LANES-1:0] score;
  logic [               LANES-1:0] chain_busy;

  // The lane holds the anchor in its registers for the whole rescan and
  // streams one far store row of predecessors per cycle.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_pe
      hsl_pea_pe #(
          .DIRECT_PRED(1)
      ) u_pe (
          .clk            (clk),
          .rst_n          (rst_n),
          .row_own        (1'b0),
          .advance        (1'b1),
          .op_valid       (op_valid),
          .shift          (1'b0),
          .clear          (1'b0),
          .gamma          (gamma),
          .max_gap        (max_gap),
          .cur_gc         (1'b0),
          .cur_vertex     (vertex),
          .cur_r_end      (r_end),
          .cur_q_end      (q_end),
          .cur_span       (span),
          .gc_base        (24'd0),
          .gc_valid       (1'b0),
          .gc_distance    (16'd0),
          .shift_in_valid (1'b0),
          .shift_in_pred  ('0),
          .shift_out_valid(),
          .shift_out_pred (),
          .direct_valid   (direct_valid[lane]),
          .direct_pred    (direct_pred[lane*HSL_PE_PRED_W+:HSL_PE_PRED_W]),
          .score_valid    (score_valid[lane]),
          .score          (score[lane*HSL_PE_SCORE_W+:HSL_PE_SCORE_W]),
          .chain_busy     (chain_busy[lane]),
          .src_load       (1'b0),
          .mis_src        ('0),
          .ins1_src       ('0),
          .del1_src       ('0),
          .ins2_src       ('0),
          .del2_src       ('0),
          .src_diag       ('0),
          .src_lane_on    (1'b0),
          .src_origin     (1'b0),
          .q_len          ('0),
          .p_len          ('0),
          .compute        (1'b0),
          .extend         (1'b0),
          .fix            (1'b0),
          .fix_offset     ('0),
          .finish         (1'b0),
          .lane_m         (),
          .lane_query     (),
          .wbuf_m         (),
          .wbuf_ins1      (),
          .wbuf_del1      (),
          .wbuf_ins2      (),
          .wbuf_del2      (),
          .wbuf_diag      ()
      );
    end
  endgenerate

  // EXPECTED SCORES
  typedef struct {
    bit valid[LANES];
    longint score[LANES];
    longint dr[LANES];
    longint dq[LANES];
  } row_expect_t;

  row_expect_t pending[$];
  int errors = 0;
  int checked = 0;
  int scored = 0;

  function automatic row_expect_t expect_row(anchor_t a, anchor_t p[LANES], bit valid[LANES],
                                             bit issued);
    row_expect_t row;
    for (int i = 0; i < LANES; i++) begin
      longint dr = longint'(a.r_end) - p[i].r_end;
      longint dq = a.q_end - p[i].q_end;
      row.dr[i] = dr;
      row.dq[i] = dq;
      row.valid[i] = issued && valid[i] && p[i].vertex == a.vertex && dr > 0 && dq > 0 &&
          dr <= max_gap && dq <= max_gap;
      row.score[i] = 0;
      if (row.valid[i]) begin
        int d = int'((dr > dq) ? dr - dq : dq - dr);
        longint low = (dr < dq) ? dr : dq;
        if (a.span < low) low = a.span;
        row.score[i] = (low << 4) - chain_math::penalty(gamma, d);
      end
    end
    return row;
  endfunction

  task automatic check_row(row_expect_t row);
    for (int i = 0; i < LANES; i++) begin
      checked++;
      if (score_valid[i] !== row.valid[i]) begin
        $display("FAIL: lane %0d valid %b, expected %b (dr %0d dq %0d)", i, score_valid[i],
                 row.valid[i], row.dr[i], row.dq[i]);
        errors++;
      end else if (row.valid[i]) begin
        scored++;
        if ($signed(score[i*HSL_PE_SCORE_W+:HSL_PE_SCORE_W]) != row.score[i]) begin
          $display("FAIL: lane %0d scored %0d, expected %0d (dr %0d dq %0d gamma %0d)", i,
                   $signed(score[i*HSL_PE_SCORE_W+:HSL_PE_SCORE_W]), row.score[i], row.dr[i],
                   row.dq[i], gamma);
          errors++;
        end
      end
    end
  endtask

  // One cycle of the lane: check the row issued STAGES cycles ago, then
  // present the next one.
  task automatic step(anchor_t a, bit issue);
    anchor_t p[LANES];
    bit valid[LANES];
    logic [HSL_PE_ANCHOR_W-1:0] word;
    if (pending.size() == STAGES) check_row(pending.pop_front());
    for (int i = 0; i < LANES; i++) begin
      longint back_r;
      longint back_q;
      p[i].vertex = ($urandom_range(4) == 0) ? $urandom_range(3) : a.vertex;
      back_r = longint'($urandom_range(6000)) - 30;
      if ($urandom_range(3) == 0) back_q = longint'($urandom_range(70000)) - 10;
      else back_q = back_r + longint'($urandom_range(60)) - 30;
      p[i].r_end = (a.r_end - back_r < 0) ? 0 : (a.r_end - back_r > 65535) ? 65535 :
          int'(a.r_end - back_r);
      p[i].q_end = (a.q_end - back_q < 0) ? 0 : a.q_end - back_q;
      valid[i] = ($urandom_range(5) != 0);
      direct_valid[i] = valid[i];
      word = pe_anchor(p[i].vertex, p[i].r_end, p[i].q_end, 1'b0);
      direct_pred[i*HSL_PE_PRED_W+:HSL_PE_PRED_W] = word[HSL_PE_ANCHOR_PRED_LSB+:HSL_PE_PRED_W];
    end
    op_valid = issue;
    pending.push_back(expect_row(a, p, valid, issue));
    @(negedge clk);
  endtask

  // One rescan: a fixed anchor and job, a run of rows with gaps, then a drain.
  task automatic run_anchor();
    anchor_t a;
    int rows;
    a.vertex = $urandom_range(3);
    a.r_end = $urandom_range(65535);
    a.q_end = (longint'($urandom_range(3)) << 16) | $urandom_range(65535);
    a.span = $urandom_range(255, 1);
    gamma = ($urandom_range(3) == 0) ? 16'hffff : 16'($urandom_range(8192));
    max_gap = ($urandom_range(3) == 0) ? 16'hffff : 16'($urandom_range(5000, 10));
    vertex = 16'(a.vertex);
    r_end = 16'(a.r_end);
    q_end = 32'(a.q_end);
    span = 8'(a.span);
    rows = $urandom_range(12, 1);
    for (int k = 0; k < rows; k++) step(a, $urandom_range(5) != 0);
    repeat (STAGES) step(a, 1'b0);
  endtask

  initial begin
    rst_n = 1'b0;
    op_valid = 1'b0;
    gamma = '0;
    max_gap = '0;
    vertex = '0;
    r_end = '0;
    q_end = '0;
    span = '0;
    direct_valid = '0;
    direct_pred = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (ANCHORS) run_anchor();
    while (pending.size() > 0) begin
      check_row(pending.pop_front());
      @(negedge clk);
    end
    if (chain_busy !== '0) begin
      $display("FAIL: the lane still holds an operation");
      errors++;
    end
    $display("pea_group: %0d lane results checked, %0d transition scores", checked, scored);
    if (errors == 0 && scored > 2000) $display("PASS");
    else $display("FAIL: %0d errors, %0d scores", errors, scored);
    $finish;
  end
endmodule

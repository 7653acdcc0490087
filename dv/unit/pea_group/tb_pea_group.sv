// Group operations on one row of the PE array, scored against equation 1 of the chaining reference.
`timescale 1ns / 1ps

`include "pea_chain_ref.svh"

module tb_pea_group;
  timeunit 1ns; timeprecision 1ps;
  import hsl_unit_pkg::*;

  localparam int PES = 12;
  localparam int OPS = 300;
  localparam int STAGES = 5;

  logic clk = 1'b0;
  always #0.87 clk = !clk;

  logic                           rst_n;
  logic                           advance;
  logic                           op_valid;
  logic                           group;
  logic [                   15:0] gamma;
  logic [                   15:0] max_gap;
  logic [    HSL_PE_ANCHOR_W-1:0] anchor;
  logic [                    7:0] span;
  logic                           load;
  logic [HSL_PE_ANCHOR_W*PES-1:0] load_pred;
  logic [                PES-1:0] score_valid;
  logic [ HSL_PE_SCORE_W*PES-1:0] score;
  logic                           chain_busy;

  hsl_pea_array #(
      .ROWS(1)
  ) u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .chain_row_advance(advance),
      .chain_row_valid  (op_valid),
      .chain_row_shift  (1'b0),
      .chain_row_clear  (1'b0),
      .chain_row_group  (group),
      .chain_row_gamma  (gamma),
      .chain_row_max_gap(max_gap),
      .chain_row_anchor (anchor),
      .chain_row_span   (span),
      .chain_row_base   (24'd0),
      .chain_entry_pred (65'd0),
      .chain_gc_cand    (136'd0),
      .chain_load       (load),
      .chain_load_pred  (load_pred),
      .array_chain_valid(score_valid),
      .array_chain_score(score),
      .array_chain_busy (chain_busy),
      .row_own          (1'b0),
      .row_src_load     (1'b0),
      .row_src          ('0),
      .row_q_len        (12'd0),
      .row_p_len        (12'd0),
      .row_compute      (1'b0),
      .row_extend       (1'b0),
      .row_fix          ('0),
      .row_fix_offset   ('0),
      .row_finish       (1'b0),
      .array_lane_m     (),
      .array_lane_query (),
      .array_wbuf       ()
  );

  int errors = 0;
  int checked = 0;
  int scored = 0;

  // One group operation: load twelve predecessors, present the anchor and
  // read the twelve transition scores after the five stages.
  task automatic run_op();
    anchor_t a;
    anchor_t p[PES];
    bit valid[PES];
    a.vertex = $urandom_range(3);
    a.r_end = $urandom_range(65535);
    a.q_end = (longint'($urandom_range(3)) << 16) | $urandom_range(65535);
    a.span = $urandom_range(255, 1);
    gamma = ($urandom_range(3) == 0) ? 16'hffff : 16'($urandom_range(8192));
    max_gap = ($urandom_range(3) == 0) ? 16'hffff : 16'($urandom_range(5000, 10));
    @(negedge clk);
    load = 1'b1;
    for (int i = 0; i < PES; i++) begin
      longint back_r;
      longint back_q;
      p[i].vertex = ($urandom_range(4) == 0) ? $urandom_range(3) : a.vertex;
      back_r = longint'($urandom_range(6000)) - 30;
      if ($urandom_range(3) == 0) back_q = longint'($urandom_range(70000)) - 10;
      else back_q = back_r + longint'($urandom_range(60)) - 30;
      p[i].r_end = (a.r_end - back_r < 0) ? 0 : (a.r_end - back_r > 65535) ? 65535 : int'(a.r_end - back_r);
      p[i].q_end = (a.q_end - back_q < 0) ? 0 : a.q_end - back_q;
      valid[i] = ($urandom_range(5) != 0);
      load_pred[i*HSL_PE_ANCHOR_W+:HSL_PE_ANCHOR_W] = pe_anchor(
          p[i].vertex, p[i].r_end, p[i].q_end, valid[i]
      );
    end
    @(negedge clk);
    load = 1'b0;
    group = 1'b1;
    op_valid = 1'b1;
    advance = 1'b1;
    anchor = pe_anchor(a.vertex, a.r_end, a.q_end, 1'b0);
    span = 8'(a.span);
    @(negedge clk);
    op_valid = 1'b0;
    repeat (STAGES - 1) @(negedge clk);
    advance = 1'b0;
    for (int i = 0; i < PES; i++) begin
      longint dr;
      longint dq;
      bit expect_valid;
      dr = longint'(a.r_end) - p[i].r_end;
      dq = a.q_end - p[i].q_end;
      expect_valid = valid[i] && p[i].vertex == a.vertex && dr > 0 && dq > 0 && dr <= max_gap &&
          dq <= max_gap;
      checked++;
      if (score_valid[i] !== expect_valid) begin
        $display("FAIL: slot %0d valid %b, expected %b (dr %0d dq %0d)", i, score_valid[i],
                 expect_valid, dr, dq);
        errors++;
      end else if (expect_valid) begin
        int d;
        longint low;
        longint expect_score;
        d = int'((dr > dq) ? dr - dq : dq - dr);
        low = (dr < dq) ? dr : dq;
        if (a.span < low) low = a.span;
        expect_score = (low << 4) - chain_math::penalty(gamma, d);
        scored++;
        if ($signed(score[i*HSL_PE_SCORE_W+:HSL_PE_SCORE_W]) != expect_score) begin
          $display("FAIL: slot %0d scored %0d, expected %0d (dr %0d dq %0d gamma %0d)", i,
                   $signed(score[i*HSL_PE_SCORE_W+:HSL_PE_SCORE_W]), expect_score, dr, dq, gamma);
          errors++;
        end
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    advance = 1'b0;
    op_valid = 1'b0;
    group = 1'b0;
    gamma = '0;
    max_gap = '0;
    anchor = '0;
    span = '0;
    load = 1'b0;
    load_pred = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (OPS) run_op();

    // Empty operations drain the stages.
    @(negedge clk);
    advance = 1'b1;
    repeat (STAGES) @(negedge clk);
    advance = 1'b0;
    if (chain_busy !== 1'b0) begin
      $display("FAIL: the row still holds a chaining operation");
      errors++;
    end
    $display("pea_group: %0d slots checked, %0d transition scores", checked, scored);
    if (errors == 0 && scored > 500) $display("PASS");
    else $display("FAIL: %0d errors, %0d scores", errors, scored);
    $finish;
  end
endmodule

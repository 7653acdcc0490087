// Bound assertions for hsl_pea_chain.
module hsl_pea_chain_chk #(
    parameter int WINDOW = 192,
    parameter int FINAL  = 22,
    parameter int ROWS   = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic [251:0] seq_xcmd,
    input logic         seq_pea_cmd_valid,
    input logic         pea_seq_cmd_ready,
    input logic         pea_seq_done_valid,
    input logic         seq_pea_done_ready,
    input logic [  2:0] pea_seq_done_op,
    input logic         glb_req,
    input logic         glb_we,
    input logic [ 15:0] glb_addr,
    input logic         glb_gnt,
    input logic         glb_rvalid,
    input logic         pea_rmq_clear,
    input logic         pea_rmq_upd_valid,
    input logic         pea_rmq_qry_valid,
    input logic         rmq_pea_res_valid,
    input logic         pea_flt_anchor_valid,
    input logic         flt_pea_anchor_ready,
    input logic [112:0] pea_flt_anchor,
    input logic         pea_flt_chain_valid,
    input logic         flt_pea_chain_ready,
    input logic [160:0] pea_flt_chain,
    input logic         pea_flt_lc_last,
    input logic         flt_pea_gc_valid,
    input logic         pea_flt_gc_ready,
    input logic [172:0] flt_pea_gc,
    input logic         pea_flt_gcr_valid,
    input logic         flt_pea_gcr_ready,
    input logic [ 40:0] pea_flt_gcr,
    input logic [  2:0] state,
    input logic [  2:0] op_code,
    input logic         advance,
    input logic         advance_hist,
    input logic         advance_far,
    input logic         fill_lc,
    input logic         fill_gc,
    input logic         slot_valid,
    input logic         op_valid,
    input logic [170:0] op,
    input logic [ 15:0] gamma,
    input logic [ 15:0] max_gap,
    input logic         word_fifo_ready,
    input logic         res_fifo_ready,
    input logic         res_fifo_valid,
    input logic         res_take,
    input logic         anchor_fifo_ready,
    input logic         chain_fifo_ready,
    input logic         chain_push,
    input logic         gcr_fifo_ready,
    input logic         final_fresh,
    input logic         final_gc,
    input logic         hold,
    input logic         rescan_start,
    input logic         rescan_stall,
    input logic         rescan_done
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LC = 3'd1;
  localparam logic [2:0] ST_GC = 3'd2;
  localparam logic [2:0] ST_DONE = 3'd6;
  localparam logic [2:0] OP_LC = 3'd0;
  localparam logic [2:0] OP_GC = 3'd1;
  localparam int OP_VERTEX = 15;
  localparam int OP_R_END = 31;
  localparam int OP_Q_END = 47;
  localparam int OP_SPAN = 79;
  localparam int OP_START = 87;

  // WINDOW BUDGET
  // An update leaves one cycle after stage FINAL, the PE unit registers it
  // once more, and the tree shows it to queries one cycle later, while the
  // last anchor of a range entered WINDOW + 1 cycles before the query. So
  // WINDOW must be at least FINAL + 2.
  initial begin
    a_window_covers_latency :
    assert (WINDOW >= FINAL + 2)
    else $error("window %0d does not cover the chaining latency %0d", WINDOW, FINAL + 2);
  end

  // COMMAND AND DONE HANDSHAKES
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_pea_cmd_valid && !pea_seq_cmd_ready |=> seq_pea_cmd_valid && $stable(
      seq_xcmd
  ));

  a_cmd_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_pea_cmd_valid |-> seq_xcmd[2:0] inside {OP_LC, OP_GC});

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pea_seq_done_valid && !seq_pea_done_ready |=> pea_seq_done_valid && $stable(
      pea_seq_done_op
  ));

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) pea_seq_cmd_ready |-> !pea_seq_done_valid);

  // GLOBAL BUFFER PORT
  a_glb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) glb_req && !glb_gnt |=> glb_req && $stable(
      glb_addr
  ));

  a_glb_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) glb_req |-> !glb_we);

  a_word_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) glb_rvalid |-> word_fifo_ready);

  // RESULT STREAMS
  a_anchor_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pea_flt_anchor_valid && !flt_pea_anchor_ready |=> pea_flt_anchor_valid && $stable(
      pea_flt_anchor
  ));

  a_chain_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pea_flt_chain_valid && !flt_pea_chain_ready |=>
      pea_flt_chain_valid && $stable(
      {pea_flt_lc_last, pea_flt_chain}
  ));

  a_gcr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pea_flt_gcr_valid && !flt_pea_gcr_ready |=> pea_flt_gcr_valid && $stable(
      pea_flt_gcr
  ));

  a_gc_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_pea_gc_valid && !pea_flt_gc_ready |=> flt_pea_gc_valid && $stable(
      flt_pea_gc
  ));

  // Credits reserve room at entry, so no result FIFO is ever pushed full.
  a_anchor_room :
  assert property (@(posedge clk) disable iff (!rst_n) final_fresh && !final_gc |-> anchor_fifo_ready);

  a_chain_room :
  assert property (@(posedge clk) disable iff (!rst_n) chain_push |-> chain_fifo_ready);

  a_gcr_room :
  assert property (@(posedge clk) disable iff (!rst_n) final_fresh && final_gc |-> gcr_fifo_ready);

  a_chain_count_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) pea_flt_chain_valid |-> pea_flt_chain[148:136] != 0);

  // RANGE QUERY
  // Answers have a fixed latency and the pipeline never runs ahead of them.
  a_res_room :
  assert property (@(posedge clk) disable iff (!rst_n) rmq_pea_res_valid |-> res_fifo_ready);

  a_res_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) res_take |-> res_fifo_valid);

  a_query_in_lc :
  assert property (@(posedge clk) disable iff (!rst_n) pea_rmq_qry_valid |-> $past(state == ST_LC));

  a_update_in_lc :
  assert property (@(posedge clk) disable iff (!rst_n) pea_rmq_upd_valid |-> op_code == OP_LC);

  a_clear_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) pea_rmq_clear |-> $past(pea_seq_cmd_ready));

  // ENTRY
  a_entry_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_lc |-> state == ST_LC) and (fill_gc |-> state == ST_GC) and !(fill_lc && fill_gc));

  a_entry_advances :
  assert property (@(posedge clk) disable iff (!rst_n) fill_lc || fill_gc |=> slot_valid && advance);

  a_slot_advances :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> advance);

  // REPLICATED REGISTERS
  // Synthesis keeps the copies apart, so they must hold exactly the value of
  // the register they stand for.
  a_advance_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance_hist == advance && advance_far == advance);

  for (genvar row = 0; row < ROWS; row++) begin : g_row_copies
    a_row_enable :
    assert property (@(posedge clk) disable iff (!rst_n)
        hsl_pea_chain.g_row[row].row_advance_q == advance &&
        hsl_pea_chain.g_row[row].row_enter_q == slot_valid);

    a_row_fields :
    assert property (@(posedge clk) disable iff (!rst_n) op_valid |->
        hsl_pea_chain.g_row[row].row_gc_q == op[0] &&
        hsl_pea_chain.g_row[row].row_vertex_q == op[OP_VERTEX+:16] &&
        hsl_pea_chain.g_row[row].row_r_end_q == op[OP_R_END+:16] &&
        hsl_pea_chain.g_row[row].row_q_end_q == op[OP_Q_END+:32] &&
        hsl_pea_chain.g_row[row].row_span_q[0] == op[OP_SPAN+:8] &&
        hsl_pea_chain.g_row[row].row_start_q[0] == op[OP_START+:24]);

    a_row_job :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid |->
        hsl_pea_chain.g_row[row].row_gamma_q == gamma &&
        hsl_pea_chain.g_row[row].row_max_gap_q == max_gap);
  end

  // RESCAN
  // A rescan stops the entry and the enable until its result is in, and
  // ends within its longest scan of 64 rows.
  a_hold_blocks_entry :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !fill_lc && !fill_gc);

  a_stall_blocks_advance :
  assert property (@(posedge clk) disable iff (!rst_n) rescan_stall |-> !advance);

  a_rescan_in_lc :
  assert property (@(posedge clk) disable iff (!rst_n) rescan_start |-> op_code == OP_LC);

  a_rescan_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rescan_start |-> !rescan_stall);

  a_rescan_ends :
  assert property (@(posedge clk) disable iff (!rst_n) rescan_start |-> ##[3:80] rescan_done);

  // LONGEST RESCAN STALL
  // The far range holds at most 1024 - WINDOW anchors, so it touches at most
  // (1024 - WINDOW)/16 + 1 rows of the far store. A rescan holds the stream
  // in its start cycle and while its stall is set, 3 cycles with no row and
  // 15 + n with n rows: 68 cycles in the large build and 77 in the small.
  localparam int RESCAN_ROWS_MAX = (1024 - WINDOW + 15) / 16 + 1;
  localparam int RESCAN_STALL_MAX = 15 + RESCAN_ROWS_MAX;

  // Cycles the stream has been held by the rescan in work, its start
  // cycle included, and the longest hold seen (kept over resets).
  int stall_run;
  int stall_longest = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_run <= 0;
    else if (rescan_start) stall_run <= 1;
    else if (rescan_stall) stall_run <= stall_run + 1;
    else stall_run <= 0;
  end

  always @(posedge clk) if (rst_n && stall_run > stall_longest) stall_longest = stall_run;

  a_rescan_stall_max :
  assert property (@(posedge clk) disable iff (!rst_n) stall_run <= RESCAN_STALL_MAX);

  a_rescan_stall_min :
  assert property (@(posedge clk) disable iff (!rst_n) rescan_start |=> rescan_stall [* 2]);

  final
    $display("hsl_pea_chain_chk: longest rescan stall %0d cycles, bound %0d (W = %0d)",
             stall_longest, RESCAN_STALL_MAX, WINDOW);

  c_rescan_empty :
  cover property (@(posedge clk) disable iff (!rst_n) rescan_start ##3 rescan_done);

  c_rescan_scan :
  cover property (@(posedge clk) disable iff (!rst_n) rescan_start ##[16:80] rescan_done);

  // PROGRESS
  // The last chain closes every linear chaining command before its done.
  int last_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_seen <= 0;
    else if (pea_seq_cmd_ready && seq_pea_cmd_valid) last_seen <= 0;
    else if (pea_flt_chain_valid && flt_pea_chain_ready && pea_flt_lc_last)
      last_seen <= last_seen + 1;
  end

  a_last_once :
  assert property (@(posedge clk) disable iff (!rst_n) last_seen <= 1);

  a_lc_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pea_seq_done_valid && op_code == OP_LC |-> last_seen == 1);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pea_seq_cmd_ready,
        pea_seq_done_valid,
        glb_req,
        pea_rmq_clear,
        pea_rmq_upd_valid,
        pea_rmq_qry_valid,
        pea_flt_anchor_valid,
        pea_flt_chain_valid,
        pea_flt_gc_ready,
        pea_flt_gcr_valid
      }
  ));

  // COVERAGE
  c_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n) fill_lc [* 16]);

  c_stall_in_lc :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_LC && !fill_lc);

  c_gc_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) fill_gc ##1 fill_gc);

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_DONE && seq_pea_done_ready);

endmodule

bind hsl_pea_chain hsl_pea_chain_chk #(
    .WINDOW(WINDOW),
    .FINAL (FINAL),
    .ROWS  (ROWS)
) u_hsl_pea_chain_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_xcmd            (seq_xcmd),
    .seq_pea_cmd_valid   (seq_pea_cmd_valid),
    .pea_seq_cmd_ready   (pea_seq_cmd_ready),
    .pea_seq_done_valid  (pea_seq_done_valid),
    .seq_pea_done_ready  (seq_pea_done_ready),
    .pea_seq_done_op     (pea_seq_done_op),
    .glb_req             (glb_req),
    .glb_we              (glb_we),
    .glb_addr            (glb_addr),
    .glb_gnt             (glb_gnt),
    .glb_rvalid          (glb_rvalid),
    .pea_rmq_clear       (pea_rmq_clear),
    .pea_rmq_upd_valid   (pea_rmq_upd_valid),
    .pea_rmq_qry_valid   (pea_rmq_qry_valid),
    .rmq_pea_res_valid   (rmq_pea_res_valid),
    .pea_flt_anchor_valid(pea_flt_anchor_valid),
    .flt_pea_anchor_ready(flt_pea_anchor_ready),
    .pea_flt_anchor      (pea_flt_anchor),
    .pea_flt_chain_valid (pea_flt_chain_valid),
    .flt_pea_chain_ready (flt_pea_chain_ready),
    .pea_flt_chain       (pea_flt_chain),
    .pea_flt_lc_last     (pea_flt_lc_last),
    .flt_pea_gc_valid    (flt_pea_gc_valid),
    .pea_flt_gc_ready    (pea_flt_gc_ready),
    .flt_pea_gc          (flt_pea_gc),
    .pea_flt_gcr_valid   (pea_flt_gcr_valid),
    .flt_pea_gcr_ready   (flt_pea_gcr_ready),
    .pea_flt_gcr         (pea_flt_gcr),
    .state               (state_q),
    .op_code             (op_code_q),
    .advance             (advance_q),
    .advance_hist        (advance_hist_q),
    .advance_far         (advance_far_q),
    .fill_lc             (fill_lc),
    .fill_gc             (fill_gc),
    .slot_valid          (slot_valid_q),
    .op_valid            (op_valid_q[0]),
    .op                  (op_q[0]),
    .gamma               (gamma_q),
    .max_gap             (max_gap_q),
    .word_fifo_ready     (u_feed.fifo_in_ready),
    .res_fifo_ready      (u_range.fifo_in_ready),
    .res_fifo_valid      (u_range.fifo_valid),
    .res_take            (res_take),
    .anchor_fifo_ready   (u_out.anchor_in_ready),
    .chain_fifo_ready    (u_out.chain_in_ready),
    .chain_push          (u_out.chain_push_q),
    .gcr_fifo_ready      (u_out.gcr_in_ready),
    .final_fresh         (final_fresh_q),
    .final_gc            (op_q[FINAL][0]),
    .hold                (hold),
    .rescan_start        (rescan_start),
    .rescan_stall        (rescan_stall),
    .rescan_done         (rescan_done)
);

// Linear and graph chaining through hsl_pea_chain and hsl_rmq against a reference model of the recurrence.
`timescale 1ns / 1ps

interface hsl_pea_chain_if (
    input logic clk
);
  logic          rst_n;
  logic [1583:0] cmd_job_ctx;
  logic [ 251:0] seq_xcmd;
  logic          seq_pea_cmd_valid;
  logic          pea_seq_cmd_ready;
  logic          pea_seq_done_valid;
  logic          seq_pea_done_ready;
  logic [   2:0] pea_seq_done_op;
  logic          glb_req;
  logic          glb_we;
  logic [  15:0] glb_addr;
  logic          glb_gnt;
  logic          glb_rvalid;
  logic [ 255:0] glb_rdata;
  logic          anchor_valid;
  logic          anchor_ready;
  logic [ 112:0] anchor;
  logic          chain_valid;
  logic          chain_ready;
  logic [ 160:0] chain;
  logic          lc_last;
  logic          gc_valid;
  logic          gc_ready;
  logic [ 172:0] gc;
  logic          gcr_valid;
  logic          gcr_ready;
  logic [  40:0] gcr;
  logic          lc_anchor;
endinterface

`include "pea_chain_ref.svh"

module tb_pea_chain #(
    parameter int ROWS = 4
);
  import hsl_unit_pkg::*;

  localparam int WINDOW = 12 * ROWS;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int JCTX_W = 528;
  localparam int OP_LC = 0;
  localparam int OP_GC = 1;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_pea_chain_if bus (.clk(clk));

  logic         rmq_clear;
  logic         rmq_upd_valid;
  logic [ 11:0] rmq_upd_index;
  logic [ 73:0] rmq_upd_key;
  logic         rmq_qry_valid;
  logic [ 11:0] rmq_qry_index;
  logic [ 11:0] rmq_qry_first;
  logic         rmq_res_valid;
  logic         rmq_res_found;
  logic [ 73:0] rmq_res_key;
  logic [255:0] glb_wdata;

  // PE ARRAY
  logic [       ROWS-1:0] row_advance;
  logic [       ROWS-1:0] row_valid;
  logic [       ROWS-1:0] row_shift;
  logic [       ROWS-1:0] row_clear;
  logic [    16*ROWS-1:0] row_gamma;
  logic [    16*ROWS-1:0] row_max_gap;
  logic [    65*ROWS-1:0] row_anchor;
  logic [     8*ROWS-1:0] row_span;
  logic [    24*ROWS-1:0] row_base;
  logic [           64:0] entry_pred;
  logic [          135:0] gc_cand;
  logic                   pe_last;
  logic [    12*ROWS-1:0] score_valid;
  logic [12*26*ROWS-1:0] score;

  hsl_pea_chain #(
      .ROWS(ROWS)
  ) dut (
      .clk                 (clk),
      .rst_n               (bus.rst_n),
      .cmd_job_ctx         (bus.cmd_job_ctx),
      .seq_xcmd            (bus.seq_xcmd),
      .seq_pea_cmd_valid   (bus.seq_pea_cmd_valid),
      .pea_seq_cmd_ready   (bus.pea_seq_cmd_ready),
      .pea_seq_done_valid  (bus.pea_seq_done_valid),
      .seq_pea_done_ready  (bus.seq_pea_done_ready),
      .pea_seq_done_op     (bus.pea_seq_done_op),
      .seq_pea_mode        (2'd0),
      .glb_req             (bus.glb_req),
      .glb_we              (bus.glb_we),
      .glb_addr            (bus.glb_addr),
      .glb_wdata           (glb_wdata),
      .glb_gnt             (bus.glb_gnt),
      .glb_rvalid          (bus.glb_rvalid),
      .glb_rdata           (bus.glb_rdata),
      .pea_rmq_clear       (rmq_clear),
      .pea_rmq_upd_valid   (rmq_upd_valid),
      .pea_rmq_upd_index   (rmq_upd_index),
      .pea_rmq_upd_key     (rmq_upd_key),
      .pea_rmq_qry_valid   (rmq_qry_valid),
      .pea_rmq_qry_index   (rmq_qry_index),
      .pea_rmq_qry_first   (rmq_qry_first),
      .rmq_pea_res_valid   (rmq_res_valid),
      .rmq_pea_res_found   (rmq_res_found),
      .rmq_pea_res_key     (rmq_res_key),
      .pea_flt_anchor_valid(bus.anchor_valid),
      .flt_pea_anchor_ready(bus.anchor_ready),
      .pea_flt_anchor      (bus.anchor),
      .pea_flt_chain_valid (bus.chain_valid),
      .flt_pea_chain_ready (bus.chain_ready),
      .pea_flt_chain       (bus.chain),
      .pea_flt_lc_last     (bus.lc_last),
      .flt_pea_gc_valid    (bus.gc_valid),
      .pea_flt_gc_ready    (bus.gc_ready),
      .flt_pea_gc          (bus.gc),
      .pea_flt_gcr_valid   (bus.gcr_valid),
      .flt_pea_gcr_ready   (bus.gcr_ready),
      .pea_flt_gcr         (bus.gcr),
      .pea_prf_lc_anchor   (bus.lc_anchor),
      .chain_row_advance   (row_advance),
      .chain_row_valid     (row_valid),
      .chain_row_shift     (row_shift),
      .chain_row_clear     (row_clear),
      .chain_row_gamma     (row_gamma),
      .chain_row_max_gap   (row_max_gap),
      .chain_row_anchor    (row_anchor),
      .chain_row_span      (row_span),
      .chain_row_base      (row_base),
      .chain_entry_pred    (entry_pred),
      .chain_gc_cand       (gc_cand),
      .chain_pe_last       (pe_last),
      .array_chain_valid   (score_valid),
      .array_chain_score   (score)
  );

  // The rows stay idle, so every PE follows the chaining control.
  hsl_pea_array #(
      .ROWS(ROWS)
  ) u_array (
      .clk              (clk),
      .rst_n            (bus.rst_n),
      .chain_row_advance(row_advance),
      .chain_row_valid  (row_valid),
      .chain_row_shift  (row_shift),
      .chain_row_clear  (row_clear),
      .chain_row_gamma  (row_gamma),
      .chain_row_max_gap(row_max_gap),
      .chain_row_anchor (row_anchor),
      .chain_row_span   (row_span),
      .chain_row_base   (row_base),
      .chain_entry_pred (entry_pred),
      .chain_gc_cand    (gc_cand),
      .array_chain_valid(score_valid),
      .array_chain_score(score),
      .array_chain_busy (),
      .row_own          ('0),
      .row_src_load     ('0),
      .row_src          ('0),
      .row_q_len        ('0),
      .row_p_len        ('0),
      .row_compute      ('0),
      .row_extend       ('0),
      .row_fix          ('0),
      .row_fix_offset   ('0),
      .row_finish       ('0),
      .array_lane_m     (),
      .array_lane_query (),
      .array_wbuf       ()
  );

  hsl_rmq #(
      .WINDOW(WINDOW)
  ) u_rmq (
      .clk      (clk),
      .rst_n    (bus.rst_n),
      .clear    (rmq_clear),
      .upd_valid(rmq_upd_valid),
      .upd_index(rmq_upd_index),
      .upd_key  (rmq_upd_key),
      .qry_valid(rmq_qry_valid),
      .qry_index(rmq_qry_index),
      .qry_first(rmq_qry_first),
      .res_valid(rmq_res_valid),
      .res_found(rmq_res_found),
      .res_key  (rmq_res_key)
  );

  chain_model model;
  int cycle = 0;
  int errors = 0;
  int grant_pct = 100;
  int ready_pct = 100;
  int gc_pct = 100;
  logic [255:0] memory[int];
  logic [112:0] expect_anchor[$];
  logic [161:0] expect_chain[$];
  logic [40:0] expect_gcr[$];
  int anchors_checked = 0;
  int chains_checked = 0;
  int gcr_checked = 0;
  int issue_first = -1;
  int issue_last = -1;
  int issued = 0;
  int rescans = 0;
  int rescan_rows = 0;
  int hold_cycles = 0;

  // WATCHDOG
  always @(posedge clk) cycle <= cycle + 1;

  hsl_unit_watchdog #(
      .LIMIT(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk     (clk),
      .progress(1'b0),
      .done    (1'b0)
  );

  // BUFFER MODEL
  // Port 2 is granted at random, and read data returns one cycle after the grant.
  logic        grant_next;
  logic        read_pending;
  logic [15:0] read_addr;

  always @(negedge clk) grant_next = ($urandom_range(99) < grant_pct);
  assign bus.glb_gnt = bus.glb_req && grant_next;

  always @(posedge clk or negedge bus.rst_n) begin
    if (!bus.rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= bus.glb_req && bus.glb_gnt;
      read_addr    <= bus.glb_addr;
      if (bus.glb_req && bus.glb_gnt && bus.glb_we) begin
        $display("FAIL: write on the anchor port");
        errors++;
      end
    end
  end

  assign bus.glb_rvalid = read_pending;

  always_comb begin
    if (memory.exists(int'(read_addr))) bus.glb_rdata = memory[int'(read_addr)];
    else bus.glb_rdata = '0;
  end

  // FLT SINK
  always @(negedge clk) begin
    bus.anchor_ready = ($urandom_range(99) < ready_pct);
    bus.chain_ready  = ($urandom_range(99) < ready_pct);
    bus.gcr_ready    = ($urandom_range(99) < ready_pct);
  end

  // MONITOR
  always @(posedge clk) begin
    if (bus.rst_n) begin
      if (dut.rescan_start) rescans++;
      if (dut.u_rescan.read_en) rescan_rows++;
      if (dut.hold) hold_cycles++;
      if (bus.lc_anchor) begin
        if (issue_first < 0) issue_first = cycle;
        issue_last = cycle;
        issued++;
      end
      if (bus.anchor_valid && bus.anchor_ready) begin
        anchors_checked++;
        if (expect_anchor.size() == 0) begin
          $display("FAIL: unexpected anchor result %h", bus.anchor);
          errors++;
        end else if (bus.anchor !== expect_anchor[0]) begin
          $display("FAIL: anchor %0d gave score %0d pred %0b/%0d, expected %0d pred %0b/%0d",
                   expect_anchor[0][11:0], bus.anchor[35:12], bus.anchor[36], bus.anchor[48:37],
                   expect_anchor[0][35:12], expect_anchor[0][36], expect_anchor[0][48:37]);
          errors++;
          void'(expect_anchor.pop_front());
        end else begin
          void'(expect_anchor.pop_front());
        end
      end
      if (bus.chain_valid && bus.chain_ready) begin
        chains_checked++;
        if (expect_chain.size() == 0 || {bus.lc_last, bus.chain} !== expect_chain[0]) begin
          $display("FAIL: chain %h last %0b, expected %h", bus.chain, bus.lc_last,
                   (expect_chain.size() != 0) ? expect_chain[0] : '0);
          errors++;
        end
        if (expect_chain.size() != 0) void'(expect_chain.pop_front());
      end
      if (bus.gcr_valid && bus.gcr_ready) begin
        gcr_checked++;
        if (expect_gcr.size() == 0 || bus.gcr !== expect_gcr[0]) begin
          $display("FAIL: graph chain result %h, expected %h", bus.gcr,
                   (expect_gcr.size() != 0) ? expect_gcr[0] : '0);
          errors++;
        end
        if (expect_gcr.size() != 0) void'(expect_gcr.pop_front());
      end
    end
  end

  // SEQUENCER DRIVER
  task automatic apply_reset();
    bus.rst_n = 1'b0;
    bus.seq_pea_cmd_valid = 1'b0;
    bus.seq_pea_done_ready = 1'b0;
    bus.gc_valid = 1'b0;
    bus.gc = '0;
    bus.seq_xcmd = '0;
    bus.cmd_job_ctx = '0;
    repeat (3) @(posedge clk);
    expect_anchor.delete();
    expect_chain.delete();
    expect_gcr.delete();
    @(negedge clk);
    bus.rst_n = 1'b1;
  endtask

  task automatic issue_command(int op, int slot, int anchors, int base, int gamma, int max_gap);
    logic [JCTX_W-1:0] job;
    bus.cmd_job_ctx = {1584{1'b1}};
    job = {JCTX_W{1'b1}};
    job[HSL_JD_GAMMA_LSB+:16] = 16'(gamma);
    job[HSL_JD_MAX_GAP_LSB+:16] = 16'(max_gap);
    bus.cmd_job_ctx[slot*JCTX_W+:JCTX_W] = job;
    bus.seq_xcmd = {252{1'b1}};
    bus.seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] = HSL_OP_W'(op);
    bus.seq_xcmd[HSL_XCMD_TCTX_LSB+HSL_TCTX_SLOT_LSB+:2] = 2'(slot);
    bus.seq_xcmd[HSL_XCMD_TCTX_LSB+HSL_TCTX_ANCHORS_LSB+:HSL_TD_ANCHOR_COUNT_W] =
        HSL_TD_ANCHOR_COUNT_W'(anchors);
    bus.seq_xcmd[HSL_XCMD_TCTX_LSB+HSL_TCTX_ANCHOR_BASE_LSB+:16] = 16'(base);
    bus.seq_pea_cmd_valid = 1'b1;
    do @(posedge clk); while (!bus.pea_seq_cmd_ready);
    @(negedge clk);
    bus.seq_pea_cmd_valid = 1'b0;
    bus.seq_xcmd = {252{1'b1}};
  endtask

  task automatic wait_done(int op);
    do begin
      @(negedge clk);
      bus.seq_pea_done_ready = ($urandom_range(3) != 0);
      @(posedge clk);
    end while (!(bus.pea_seq_done_valid && bus.seq_pea_done_ready));
    if (bus.pea_seq_done_op != 3'(op)) begin
      $display("FAIL: done for operation %0d, expected %0d", bus.pea_seq_done_op, op);
      errors++;
    end
    @(negedge clk);
    bus.seq_pea_done_ready = 1'b0;
  endtask

  task automatic run_tile(chain_tile tile);
    int base;
    int count;
    count = tile.anchors.size();
    base  = $urandom_range(1000);
    memory.delete();
    for (int i = 0; i < count; i++) begin
      logic [HSL_AN_W-1:0] word;
      word = anchor_word(
          tile.anchors[i].vertex, tile.anchors[i].r_end, tile.anchors[i].q_end, tile.anchors[i].span
      );
      word[HSL_AN_FLAGS_LSB+:HSL_AN_FLAGS_W] = 8'($urandom);
      word[HSL_AN_W-1:HSL_AN_FLAGS_LSB+HSL_AN_FLAGS_W] = {$urandom(), 16'($urandom())};
      if (!memory.exists(base + i / 2))
        memory[base+i/2] = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
      memory[base+i/2][(i%2)*HSL_AN_W+:HSL_AN_W] = word;
    end
    model.run(tile);
    foreach (model.result[i]) expect_anchor.push_back(model.anchor_word(tile, i));
    foreach (model.chains[i])
      expect_chain.push_back({(i == model.chains.size() - 1), model.chains[i]});
    issue_first = -1;
    issued = 0;
    rescans = 0;
    rescan_rows = 0;
    hold_cycles = 0;
    issue_command(OP_LC, $urandom_range(2), count, base, tile.gamma, tile.max_gap);
    wait_done(OP_LC);
    if (expect_anchor.size() != 0 || expect_chain.size() != 0) begin
      $display("FAIL: %0d anchor results and %0d chains missing", expect_anchor.size(),
               expect_chain.size());
      errors++;
      expect_anchor.delete();
      expect_chain.delete();
    end
  endtask

  task automatic run_gc(gc_batch batch);
    int sent;
    bit taken;
    foreach (batch.expected[i]) expect_gcr.push_back(batch.expected[i]);
    issue_command(OP_GC, $urandom_range(2), 0, 0, batch.gamma, 0);
    sent = 0;
    while (sent < batch.items.size()) begin
      if (!bus.gc_valid) bus.gc_valid = ($urandom_range(99) < gc_pct);
      bus.gc = batch.items[sent];
      @(posedge clk);
      taken = bus.gc_valid && bus.gc_ready;
      @(negedge clk);
      if (taken) begin
        sent++;
        bus.gc_valid = 1'b0;
      end
    end
    bus.gc_valid = 1'b0;
    wait_done(OP_GC);
    if (expect_gcr.size() != 0) begin
      $display("FAIL: %0d graph chain results missing", expect_gcr.size());
      errors++;
      expect_gcr.delete();
    end
  endtask

  function automatic real report_rate(string name);
    real rate;
    rate = real'(issued) / real'(issue_last - issue_first + 1);
    $display("INFO: %s: %0d anchors at %0.3f anchors per cycle, %0d rescans of %0d rows in %0d held cycles",
             name, issued, rate, rescans, rescan_rows, hold_cycles);
    return rate;
  endfunction

  task automatic set_rates(int grant, int ready, int gc);
    grant_pct = grant;
    ready_pct = ready;
    gc_pct = gc;
  endtask

  initial begin
    chain_tile tile;
    gc_batch batch;
    real rate;
    int hidden_before;
    model = new(WINDOW);
    tile  = new();
    batch = new();
    set_rates(100, 100, 100);
    apply_reset();

    // DIRECTED LINEAR CHAINING
    tile.gamma   = 410;
    tile.max_gap = 5000;
    tile.build(1, 1);
    run_tile(tile);
    tile.build(2 * WINDOW + 40, 4096);
    run_tile(tile);
    tile.max_gap = 65535;
    tile.gamma   = 0;
    tile.build(3000, 4096);
    run_tile(tile);
    tile.gamma   = 100;
    tile.max_gap = 20000;
    tile.build_range(WINDOW, 12);
    run_tile(tile);

    // HIDDEN AND REPEATED PREDECESSORS
    hidden_before = model.range_preds;
    tile.build_hidden(WINDOW, 3);
    run_tile(tile);
    if (model.range_preds - hidden_before < 3) begin
      $display("FAIL: the hidden tile took %0d predecessors from beyond the window",
               model.range_preds - hidden_before);
      errors++;
    end
    hidden_before = model.range_preds;
    tile.build_split_row();
    run_tile(tile);
    if (model.result[1100].pred !== 79) begin
      $display("FAIL: the split row tile chained anchor 1100 to %0d", model.result[1100].pred);
      errors++;
    end
    tile.gamma   = 40;
    tile.max_gap = 5000;
    tile.build_repeat(2000, 11, 6);
    run_tile(tile);
    report_rate("tandem repeat, period 11, 6 copies");
    tile.gamma = 600;
    tile.build_repeat(900, 37, 3);
    run_tile(tile);
    report_rate("tandem repeat, period 37, 3 copies");

    // DENSE COLINEAR CHAIN
    tile.gamma   = 100;
    tile.max_gap = 5000;
    tile.build_dense(2000, 63);
    run_tile(tile);
    rate = report_rate("dense colinear chain, span 63");
    if (rate < 0.9) begin
      $display("FAIL: dense colinear chain issued at %0.3f anchors per cycle", rate);
      errors++;
    end

    // THROUGHPUT
    tile.gamma   = 820;
    tile.max_gap = 2000;
    tile.build(2000, 30);
    run_tile(tile);
    rate = report_rate("2000-anchor tile");
    if (issued != 2000 || rate < 0.9) begin
      $display("FAIL: issue rate %0.3f below 0.9", rate);
      errors++;
    end

    // RANDOM LINEAR CHAINING
    repeat (14) begin
      if (!tile.randomize()) errors++;
      set_rates($urandom_range(100, 20), $urandom_range(100, 10), 100);
      run_tile(tile);
    end
    set_rates(100, 100, 100);

    // GRAPH CHAINING
    batch.gamma = 4096;
    batch.score_class = 1;
    batch.build(1);
    run_gc(batch);
    batch.build(40);
    run_gc(batch);
    repeat (8) begin
      if (!batch.randomize()) errors++;
      set_rates(100, $urandom_range(100, 10), $urandom_range(100, 10));
      run_gc(batch);
    end
    set_rates(100, 100, 100);

    // RESET UNDER TRAFFIC
    tile.gamma   = 100;
    tile.max_gap = 3000;
    tile.build(1500, 20);
    fork
      run_tile(tile);
    join_none
    repeat (700) @(posedge clk);
    disable fork;
    apply_reset();
    tile.build(700, 10);
    run_tile(tile);

    errors += model.bound_errors;
    $display("INFO: predecessors %0d near, %0d far in the window, %0d from the range",
             model.near_preds, model.far_preds, model.range_preds);
    if (anchors_checked < 10000 || chains_checked < 100 || gcr_checked < 200 ||
        model.transitions < 1000 || model.far_preds < 20 || model.range_preds < 10) begin
      $display("FAIL: only %0d anchors, %0d chains, %0d graph results, %0d transitions checked",
               anchors_checked, chains_checked, gcr_checked, model.transitions);
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS: tb_pea_chain, %0d anchors, %0d chains, %0d graph results, %0d transitions",
          anchors_checked,
          chains_checked,
          gcr_checked,
          model.transitions
      );
    else $display("FAIL: tb_pea_chain with %0d errors", errors);
    $finish;
  end
endmodule

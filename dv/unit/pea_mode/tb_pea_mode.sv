// One PE array switched between chaining, alignment and edit distance, with the switch timed at its ports.
`timescale 1ns / 1ps

`include "pea_chain_ref.svh"
`include "pea_row_ref.svh"

module tb_pea_mode #(
    parameter int ROWS = 4
);
  timeunit 1ns; timeprecision 1ps;
  import hsl_unit_pkg::*;

  localparam int WINDOW = 12 * ROWS;
  localparam int JCTX_W = 528;
  localparam int OP_LC = 0;
  localparam int OP_GC = 1;
  localparam logic [1:0] MODE_CHAIN = 2'd0;
  localparam logic [1:0] MODE_ALIGN = 2'd1;
  localparam logic [1:0] MODE_EDIT = 2'd2;
  localparam int SWITCH_LIMIT = 3;
  localparam int WATCHDOG = 3000000;
  localparam int ROUNDS = 2;

  logic clk = 1'b0;
  always #0.87 clk = !clk;

  // SEQUENCER SIDE
  logic                   rst_n;
  logic [ 3*JCTX_W-1:0]   cmd_job_ctx;
  logic [        251:0]   seq_xcmd;
  logic                   cmd_valid;
  logic                   cmd_ready;
  logic                   done_valid;
  logic                   done_ready;
  logic [          2:0]   done_op;
  logic [          1:0]   mode;
  logic [     ROWS-1:0]   item_valid;
  logic [     ROWS-1:0]   item_ready;
  logic [ HSL_ITEM_W-1:0]   item;
  logic [     ROWS-1:0]   sbuf_we;
  logic                   sbuf_path;
  logic                   sbuf_slot;
  logic [          3:0]   sbuf_addr;
  logic [        255:0]   sbuf_data;
  logic [     ROWS-1:0]   row_busy;

  // GLOBAL BUFFER
  logic                   glb_req;
  logic                   glb_we;
  logic [         15:0]   glb_addr;
  logic [        255:0]   glb_wdata;
  logic                   glb_gnt;
  logic                   glb_rvalid;
  logic [        255:0]   glb_rdata;

  // RANGE QUERY
  logic                   rmq_clear;
  logic                   rmq_upd_valid;
  logic [         11:0]   rmq_upd_index;
  logic [         73:0]   rmq_upd_key;
  logic                   rmq_qry_valid;
  logic [         11:0]   rmq_qry_index;
  logic [         11:0]   rmq_qry_first;
  logic                   rmq_res_valid;
  logic                   rmq_res_found;
  logic [         73:0]   rmq_res_key;

  // FILTER SIDE
  logic                   anchor_valid;
  logic                   anchor_ready;
  logic [        112:0]   anchor;
  logic                   chain_valid;
  logic                   chain_ready;
  logic [        160:0]   chain;
  logic                   lc_last;
  logic                   gc_valid;
  logic                   gc_ready;
  logic [        172:0]   gc;
  logic                   gcr_valid;
  logic                   gcr_ready;
  logic [         40:0]   gcr;
  logic                   ed_valid;
  logic                   ed_ready;
  logic [         49:0]   ed;

  // SCRATCHPAD
  logic [     ROWS-1:0]   spad_req;
  logic [     ROWS-1:0]   spad_we;
  logic [   5*ROWS-1:0]   spad_en;
  logic [ 5*7*ROWS-1:0]   spad_addr;
  logic [5*256*ROWS-1:0]  spad_wdata;
  logic [     ROWS-1:0]   spad_gnt;
  logic [     ROWS-1:0]   spad_rvalid;
  logic [5*256*ROWS-1:0]  spad_rdata;
  logic [     ROWS-1:0]   alloc_valid;
  logic [     ROWS-1:0]   alloc_first;
  logic [   8*ROWS-1:0]   alloc_words;
  logic [     ROWS-1:0]   alloc_ready;
  logic [     ROWS-1:0]   alloc_overflow;
  logic [   7*ROWS-1:0]   alloc_base;
  localparam int WALKERS = (ROWS + 3) / 4;  // traceback walkers, each freeing its own four rows
  logic [  WALKERS-1:0]   tbk_rvalid;
  logic [256*WALKERS-1:0] tbk_rdata;
  logic [  WALKERS-1:0]   free_valid;
  logic [4*WALKERS-1:0]   free_row;
  logic [9*WALKERS-1:0]   free_words;

  // TRACEBACK AND COUNTERS
  logic [     ROWS-1:0]   end_valid;
  logic [     ROWS-1:0]   end_ready;
  logic [HSL_AEND_W*ROWS-1:0]   end_data;
  logic [     ROWS-1:0]   prf_row_busy;
  logic                   prf_lc_anchor;
  logic [          1:0]   prf_mode;

  hsl_pea #(
      .ROWS(ROWS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_job_ctx         (cmd_job_ctx),
      .seq_xcmd            (seq_xcmd),
      .seq_pea_cmd_valid   (cmd_valid),
      .pea_seq_cmd_ready   (cmd_ready),
      .pea_seq_done_valid  (done_valid),
      .seq_pea_done_ready  (done_ready),
      .pea_seq_done_op     (done_op),
      .seq_pea_mode        (mode),
      .seq_pea_item_valid  (item_valid),
      .pea_seq_item_ready  (item_ready),
      .seq_pea_item        (item),
      .seq_pea_sbuf_we     (sbuf_we),
      .seq_pea_sbuf_path   (sbuf_path),
      .seq_pea_sbuf_slot   (sbuf_slot),
      .seq_pea_sbuf_addr   (sbuf_addr),
      .seq_pea_sbuf_data   (sbuf_data),
      .pea_seq_row_busy    (row_busy),
      .glb_req             (glb_req),
      .glb_we              (glb_we),
      .glb_addr            (glb_addr),
      .glb_wdata           (glb_wdata),
      .glb_gnt             (glb_gnt),
      .glb_rvalid          (glb_rvalid),
      .glb_rdata           (glb_rdata),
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
      .pea_flt_anchor_valid(anchor_valid),
      .flt_pea_anchor_ready(anchor_ready),
      .pea_flt_anchor      (anchor),
      .pea_flt_chain_valid (chain_valid),
      .flt_pea_chain_ready (chain_ready),
      .pea_flt_chain       (chain),
      .pea_flt_lc_last     (lc_last),
      .flt_pea_gc_valid    (gc_valid),
      .pea_flt_gc_ready    (gc_ready),
      .flt_pea_gc          (gc),
      .pea_flt_gcr_valid   (gcr_valid),
      .flt_pea_gcr_ready   (gcr_ready),
      .pea_flt_gcr         (gcr),
      .pea_flt_ed_valid    (ed_valid),
      .flt_pea_ed_ready    (ed_ready),
      .pea_flt_ed          (ed),
      .pea_spad_req        (spad_req),
      .pea_spad_we         (spad_we),
      .pea_spad_en         (spad_en),
      .pea_spad_addr       (spad_addr),
      .pea_spad_wdata      (spad_wdata),
      .spad_pea_gnt        (spad_gnt),
      .spad_pea_rvalid     (spad_rvalid),
      .spad_pea_rdata      (spad_rdata),
      .pea_spad_alloc_valid(alloc_valid),
      .pea_spad_alloc_first(alloc_first),
      .pea_spad_alloc_words(alloc_words),
      .spad_pea_alloc_ready(alloc_ready),
      .spad_pea_overflow   (alloc_overflow),
      .spad_pea_alloc_base (alloc_base),
      .pea_tbk_end_valid   (end_valid),
      .tbk_pea_end_ready   (end_ready),
      .pea_tbk_end         (end_data),
      .pea_prf_row_busy    (prf_row_busy),
      .pea_prf_lc_anchor   (prf_lc_anchor),
      .pea_prf_mode        (prf_mode)
  );

  hsl_rmq #(
      .WINDOW(WINDOW)
  ) u_rmq (
      .clk      (clk),
      .rst_n    (rst_n),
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

  hsl_spad #(
      .ROWS(ROWS)
  ) u_spad (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pea_spad_req        (spad_req),
      .pea_spad_we         (spad_we),
      .pea_spad_en         (spad_en),
      .pea_spad_addr       (spad_addr),
      .pea_spad_wdata      (spad_wdata),
      .spad_pea_gnt        (spad_gnt),
      .spad_pea_rvalid     (spad_rvalid),
      .spad_pea_rdata      (spad_rdata),
      .pea_spad_alloc_valid(alloc_valid),
      .pea_spad_alloc_first(alloc_first),
      .pea_spad_alloc_words(alloc_words),
      .spad_pea_alloc_ready(alloc_ready),
      .spad_pea_overflow   (alloc_overflow),
      .spad_pea_alloc_base (alloc_base),
      .tbk_spad_req        (1'b0),
      .tbk_spad_row        (4'd0),
      .tbk_spad_region     (3'd0),
      .tbk_spad_addr       (7'd0),
      .spad_tbk_rvalid     (tbk_rvalid),
      .spad_tbk_rdata      (tbk_rdata),
      .tbk_spad_free_valid (free_valid),
      .tbk_spad_free_row   (free_row),
      .tbk_spad_free_words (free_words),
      .spad_prf_ring_wait  ()
  );

  // STATE OF THE TEST
  chain_model         model;
  penalties           pens               [3];
  int                 cycle = 0;
  int                 errors = 0;
  logic [255:0]       memory             [int];
  logic [112:0]       expect_anchor      [$];
  logic [161:0]       expect_chain       [$];
  logic [ 40:0]       expect_gcr         [$];
  row_expect          expect_item        [int];
  int                 anchors_checked = 0;
  int                 chains_checked = 0;
  int                 gcr_checked = 0;
  int                 align_checked = 0;
  int                 edit_checked = 0;
  int                 row_items          [ROWS];
  int                 row_words          [ROWS];
  int                 free_queue         [$];
  semaphore           feeder;

  // SWITCH MONITOR
  // The last chaining issue is the operation that the chaining control marks
  // as its last one into the PEs. The row side notes every item taken and
  // the cycle the last busy row went idle.
  int                 chain_issues = 0;
  int                 chain_issue_target = -1;
  int                 chain_last_issue = -1;
  int                 chain_accept = -1;
  bit                 chain_owns = 0;
  int                 rows_idle_since = 0;
  int                 to_rows_worst = -1;
  int                 to_chain_worst = -1;
  int                 to_rows_count = 0;
  int                 to_chain_count = 0;
  bit                 await_first_item = 0;
  bit                 to_chain_pending = 0;

  always @(posedge clk) cycle <= cycle + 1;

  hsl_unit_watchdog #(
      .LIMIT(WATCHDOG)
  ) u_watchdog (
      .clk     (clk),
      .progress(1'b0),
      .done    (1'b0)
  );

  // BUFFER MODEL
  logic        read_pending;
  logic [15:0] read_addr;

  assign glb_gnt = glb_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= glb_req && glb_gnt;
      read_addr    <= glb_addr;
      if (glb_req && glb_gnt && glb_we) begin
        $display("FAIL: write on the anchor port");
        errors++;
      end
    end
  end

  assign glb_rvalid = read_pending;

  always_comb begin
    if (memory.exists(int'(read_addr))) glb_rdata = memory[int'(read_addr)];
    else glb_rdata = '0;
  end

  // FILTER AND TRACEBACK SINKS
  always @(negedge clk) begin
    anchor_ready = ($urandom_range(99) < 80);
    chain_ready  = ($urandom_range(99) < 80);
    gcr_ready    = ($urandom_range(99) < 80);
    ed_ready     = ($urandom_range(99) < 70);
    for (int r = 0; r < ROWS; r++) end_ready[r] = ($urandom_range(99) < 70);
  end

  task automatic check_row_result(int id, bit edit, int row, int score, bit overflow, int q_len,
                                  int p_len);
    row_expect e;
    if (!expect_item.exists(id)) begin
      $display("FAIL: result for item %0d, which is not in flight", id);
      errors++;
      return;
    end
    e = expect_item[id];
    expect_item.delete(id);
    if (e.edit != edit || e.overflow != overflow || (!e.overflow && e.score != score) ||
        (!edit && (e.q_len != q_len || e.p_len != p_len))) begin
      $display("FAIL: item %0d on row %0d gave %s score %0d ovf %0d, expected %s score %0d ovf %0d", id,
               row, edit ? "edit" : "align", score, overflow, e.edit ? "edit" : "align", e.score,
               e.overflow);
      errors++;
    end
    if (edit) edit_checked++;
    else align_checked++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= '0;
    end else begin
      free_valid <= '0;
      if (free_queue.size() != 0) begin
        int entry;
        int walker;
        entry = free_queue.pop_front();
        walker = (entry >> 16) / 4;
        free_valid[walker] <= 1'b1;
        free_row[walker*4+:4] <= 4'(entry >> 16);
        free_words[walker*9+:9] <= 9'(entry);
      end
      for (int r = 0; r < ROWS; r++) begin
        if (alloc_valid[r] && alloc_ready[r] && !alloc_overflow[r])
          row_words[r] += alloc_words[r*8+:8];
        if (end_valid[r] && end_ready[r]) begin
          logic [HSL_AEND_W-1:0] word;
          word = end_data[r*HSL_AEND_W+:HSL_AEND_W];
          if (word[HSL_AEND_ROW_LSB+:4] != 4'(r)) begin
            $display("FAIL: row %0d sent an end marked row %0d", r, word[HSL_AEND_ROW_LSB+:4]);
            errors++;
          end
          check_row_result(word[HSL_AEND_ID_LSB+:16], 1'b0, r, word[HSL_AEND_SCORE_LSB+:16],
                           word[HSL_AEND_OVERFLOW_BIT], word[HSL_AEND_Q_LEN_LSB+:HSL_ITEM_LEN_W],
                           word[HSL_AEND_P_LEN_LSB+:HSL_ITEM_LEN_W]);
          free_queue.push_back((r << 16) | row_words[r]);
          row_words[r] = 0;
        end
      end
      if (ed_valid && ed_ready) begin
        check_row_result(ed[HSL_EDR_ID_LSB+:16], 1'b1, -1, ed[HSL_EDR_DIST_LSB+:16],
                         ed[HSL_EDR_OVERFLOW_BIT], 0, 0);
      end
      if (anchor_valid && anchor_ready) begin
        anchors_checked++;
        if (expect_anchor.size() == 0 || anchor !== expect_anchor[0]) begin
          $display("FAIL: anchor result %h, expected %h", anchor,
                   (expect_anchor.size() != 0) ? expect_anchor[0] : '0);
          errors++;
        end
        if (expect_anchor.size() != 0) void'(expect_anchor.pop_front());
      end
      if (chain_valid && chain_ready) begin
        chains_checked++;
        if (expect_chain.size() == 0 || {lc_last, chain} !== expect_chain[0]) begin
          $display("FAIL: chain %h last %0b, expected %h", chain, lc_last,
                   (expect_chain.size() != 0) ? expect_chain[0] : '0);
          errors++;
        end
        if (expect_chain.size() != 0) void'(expect_chain.pop_front());
      end
      if (gcr_valid && gcr_ready) begin
        gcr_checked++;
        if (expect_gcr.size() == 0 || gcr !== expect_gcr[0]) begin
          $display("FAIL: graph chain result %h, expected %h", gcr,
                   (expect_gcr.size() != 0) ? expect_gcr[0] : '0);
          errors++;
        end
        if (expect_gcr.size() != 0) void'(expect_gcr.pop_front());
      end
    end
  end

  // MODE SWITCH TIMING
  always @(posedge clk) begin
    if (rst_n) begin
      if (row_busy != '0) rows_idle_since <= cycle + 1;

      if (prf_lc_anchor || (gc_valid && gc_ready)) chain_issues++;
      if (dut.chain_pe_last) begin
        if (chain_issues != chain_issue_target) begin
          $display("FAIL: last chaining issue marked after %0d of %0d operations", chain_issues,
                   chain_issue_target);
          errors++;
        end
        chain_last_issue = cycle;
        await_first_item = 1;
      end

      if (cmd_valid && cmd_ready) begin
        if (row_busy != '0 || (item_valid & item_ready) != '0) begin
          $display("FAIL: chaining command accepted in cycle %0d while rows %b are busy", cycle,
                   row_busy);
          errors++;
        end else if (to_chain_pending) begin
          int gap;
          gap = cycle - rows_idle_since;
          to_chain_count++;
          if (gap > to_chain_worst) to_chain_worst = gap;
          if (gap > SWITCH_LIMIT) begin
            $display("FAIL: chaining command accepted %0d cycles after the rows went idle", gap);
            errors++;
          end
        end
        chain_accept = cycle;
        chain_owns = 1;
        await_first_item = 0;
      end

      if ((item_valid & item_ready) != '0) begin
        if (chain_owns && (chain_last_issue < 0 || cycle - chain_last_issue < SWITCH_LIMIT)) begin
          $display("FAIL: row item taken in cycle %0d while chaining holds the array", cycle);
          errors++;
        end
        if (await_first_item) begin
          int gap;
          gap = cycle - chain_last_issue;
          to_rows_count++;
          if (gap > to_rows_worst) to_rows_worst = gap;
          if (gap > SWITCH_LIMIT) begin
            $display("FAIL: first item taken %0d cycles after the last chaining issue", gap);
            errors++;
          end
          await_first_item = 0;
          chain_owns = 0;
        end
      end
    end
  end

  // SEQUENCER DRIVER
  function automatic logic [JCTX_W-1:0] context_word(penalties pen, int gamma, int max_gap);
    return job_context(pen.x, pen.o1, pen.e1, pen.o2, pen.e2, gamma, max_gap);
  endfunction

  task automatic set_job(int gamma, int max_gap);
    for (int s = 0; s < 3; s++) cmd_job_ctx[s*JCTX_W+:JCTX_W] = context_word(pens[s], gamma, max_gap);
  endtask

  task automatic issue_command(int op, int slot, int anchors, int base);
    seq_xcmd = xcmd_word(op, slot, anchors, base);
    mode = MODE_CHAIN;
    cmd_valid = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
    to_chain_pending = 0;
  endtask

  task automatic wait_done(int op);
    done_ready = 1'b1;
    do @(posedge clk); while (!done_valid);
    if (done_op != 3'(op)) begin
      $display("FAIL: done for operation %0d, expected %0d", done_op, op);
      errors++;
    end
    @(negedge clk);
    done_ready = 1'b0;
  endtask

  // Writes an item's two sides into the slot the row reads next, then
  // presents it. The feeder and the item bus are shared by all rows.
  task automatic send_item(row_item it, int row);
    bit slot;
    feeder.get(1);
    slot = row_items[row][0];
    for (int side = 0; side < 2; side++) begin
      byte unsigned bases[$] = side ? it.path : it.query;
      for (int w = 0; w < sbuf_words(bases.size()); w++) begin
        @(negedge clk);
        sbuf_we      = '0;
        sbuf_we[row] = 1'b1;
        sbuf_path    = side[0];
        sbuf_slot    = slot;
        sbuf_addr    = w[3:0];
        sbuf_data    = sbuf_word(bases, w);
      end
    end
    @(negedge clk);
    sbuf_we         = '0;
    item            = item_word(it.id, it.edit, it.query.size(), it.path.size(), it.slot, it.id[0]);
    item_valid[row] = 1'b1;
    do @(posedge clk); while (!item_ready[row]);
    @(negedge clk);
    item_valid[row] = 1'b0;
    row_items[row]++;
    feeder.put(1);
  endtask

  // Runs count items of one kind over every row, each row taking its next
  // item when it is idle.
  int next_id = 0;

  task automatic run_items(int count, bit edit);
    row_item   it;
    row_expect e;
    int        sent;
    mode = edit ? MODE_EDIT : MODE_ALIGN;
    sent = 0;
    it = new();
    while (sent < count) begin
      for (int r = 0; r < ROWS && sent < count; r++) begin
        if (row_busy[r] || item_valid[r]) continue;
        if (!it.randomize() with {path_len < 240;}) errors++;
        it.edit = edit;
        it.id = next_id++;
        e = new();
        e.id = it.id;
        e.edit = edit;
        e.q_len = it.query.size();
        e.p_len = it.path.size();
        if (edit) begin
          e.score = row_model::levenshtein(it.query, it.path);
          e.overflow = (e.score >= 384);
        end else begin
          e.score = row_model::gotoh(it.query, it.path, pens[it.slot]);
          e.overflow = (row_model::max_region_words(pens[it.slot], e.score) > 128);
        end
        expect_item[it.id] = e;
        send_item(it, r);
        sent++;
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_rows_idle();
    do @(posedge clk); while (row_busy != '0 || expect_item.size() != 0);
  endtask

  task automatic load_tile(chain_tile tile, output int base);
    base = $urandom_range(1000);
    memory.delete();
    for (int i = 0; i < tile.anchors.size(); i++) begin
      if (!memory.exists(base + i / 2)) memory[base+i/2] = '0;
      memory[base+i/2][(i%2)*HSL_AN_W+:HSL_AN_W] = anchor_word(
          tile.anchors[i].vertex, tile.anchors[i].r_end, tile.anchors[i].q_end, tile.anchors[i].span
      );
    end
    model.run(tile);
    foreach (model.result[i]) expect_anchor.push_back(model.anchor_word(tile, i));
    foreach (model.chains[i])
      expect_chain.push_back({(i == model.chains.size() - 1), model.chains[i]});
  endtask

  // Linear chaining of one tile. When items are given, they are offered from
  // the command on, so the first one waits for the switch to the rows.
  task automatic run_lc(chain_tile tile, int items, bit edit);
    int base;
    set_job(tile.gamma, tile.max_gap);
    load_tile(tile, base);
    chain_issues = 0;
    chain_issue_target = tile.anchors.size();
    chain_last_issue = -1;
    fork
      issue_command(OP_LC, $urandom_range(2), tile.anchors.size(), base);
      if (items != 0) begin
        @(posedge clk);
        run_items(items, edit);
      end
    join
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
    set_job(batch.gamma, 0);
    foreach (batch.expected[i]) expect_gcr.push_back(batch.expected[i]);
    chain_issues = 0;
    chain_issue_target = batch.items.size();
    chain_last_issue = -1;
    issue_command(OP_GC, $urandom_range(2), 0, 0);
    sent = 0;
    while (sent < batch.items.size()) begin
      gc_valid = 1'b1;
      gc = batch.items[sent];
      @(posedge clk);
      taken = gc_valid && gc_ready;
      @(negedge clk);
      if (taken) begin
        sent++;
        gc_valid = 1'b0;
      end
    end
    gc_valid = 1'b0;
    wait_done(OP_GC);
    if (expect_gcr.size() != 0) begin
      $display("FAIL: %0d graph chain results missing", expect_gcr.size());
      errors++;
      expect_gcr.delete();
    end
  endtask

  // Edit-distance items still run when the chaining command is raised, so
  // the command times the switch back from the rows.
  task automatic edit_then_lc(int items, chain_tile tile);
    run_items(items, 1'b1);
    to_chain_pending = 1;
    run_lc(tile, 0, 1'b0);
    wait_rows_idle();
  endtask

  initial begin
    chain_tile tile;
    gc_batch   batch;

    pens[0] = new(4, 6, 2, 24, 1);
    pens[1] = new(3, 8, 3, 20, 1);
    pens[2] = new(2, 4, 2, 12, 1);
    model = new(WINDOW);
    tile = new();
    batch = new();
    feeder = new(1);

    rst_n = 1'b0;
    cmd_job_ctx = '0;
    seq_xcmd = '0;
    cmd_valid = 1'b0;
    done_ready = 1'b0;
    mode = 2'd3;
    item_valid = '0;
    item = '0;
    sbuf_we = '0;
    sbuf_path = 1'b0;
    sbuf_slot = 1'b0;
    sbuf_addr = '0;
    sbuf_data = '0;
    gc_valid = 1'b0;
    gc = '0;
    for (int r = 0; r < ROWS; r++) begin
      row_items[r] = 0;
      row_words[r] = 0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    for (int round = 0; round < ROUNDS; round++) begin
      // CHAINING, THEN ALIGNMENT
      $display("INFO: round %0d from cycle %0d", round, cycle);
      tile.gamma   = 300 + 200 * round;
      tile.max_gap = 3000;
      tile.build(400 + 300 * round, 20);
      run_lc(tile, 3 * ROWS, 1'b0);
      wait_rows_idle();

      // EDIT DISTANCE, THEN CHAINING
      $display("INFO: edit distance, then chaining, from cycle %0d", cycle);
      tile.gamma   = 100;
      tile.max_gap = 2000;
      tile.build(300, 12);
      edit_then_lc(2 * ROWS + 1, tile);

      // GRAPH CHAINING, THEN EDIT DISTANCE
      $display("INFO: graph chaining, then edit distance, from cycle %0d", cycle);
      batch.gamma = 2048;
      batch.score_class = 0;
      batch.build(30 + 10 * round);
      fork
        run_gc(batch);
        begin
          @(posedge clk iff (cmd_valid && cmd_ready));
          run_items(ROWS, 1'b1);
        end
      join
      wait_rows_idle();
    end

    repeat (50) @(posedge clk);
    errors += model.bound_errors;
    $display("pea_mode: %0d anchors, %0d chains, %0d graph results, %0d alignment and %0d edit items",
             anchors_checked, chains_checked, gcr_checked, align_checked, edit_checked);
    $display("pea_mode: chaining to rows %0d switches, worst %0d cycles; rows to chaining %0d switches, worst %0d cycles",
             to_rows_count, to_rows_worst, to_chain_count, to_chain_worst);
    if (to_rows_count < 2 * ROUNDS || to_chain_count < ROUNDS) begin
      $display("FAIL: only %0d and %0d mode switches timed", to_rows_count, to_chain_count);
      errors++;
    end
    if (anchors_checked < 1000 || align_checked < 3 * ROWS * ROUNDS ||
        edit_checked < 3 * ROWS * ROUNDS || gcr_checked < 60) begin
      $display("FAIL: too few results checked");
      errors++;
    end
    if (errors == 0) $display("PASS: tb_pea_mode");
    else $display("FAIL: tb_pea_mode with %0d errors", errors);
    $finish;
  end
endmodule

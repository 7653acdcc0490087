// Alignment rows, scratchpad and traceback together: CIGAR runs and item penalties of whole tiles.
`timescale 1ns / 1ps

// Sized for the largest array, so one class type serves every build.
interface tbk_if #(
    parameter int ROWS = 16
) (
    input logic clk
);
  logic         rst_n;
  logic [527:0] job_ctx    [3];
  logic         item_valid [ROWS];
  logic         item_ready [ROWS];
  logic [159:0] item       [ROWS];
  logic         sbuf_we    [ROWS];
  logic         sbuf_path  [ROWS];
  logic         sbuf_slot  [ROWS];
  logic [  3:0] sbuf_addr  [ROWS];
  logic [255:0] sbuf_data  [ROWS];
  logic         row_busy   [ROWS];
  logic [251:0] xcmd;
  logic         cmd_valid;
  logic         cmd_ready;
  logic         done_valid;
  logic         done_ready;
  logic         run_valid;
  logic         run_ready;
  logic [ 99:0] run;
  logic         pen_valid;
  logic         pen_ready;
  logic [ 48:0] pen;
  logic         store_full;
  logic         hold_release;
endinterface

// One alignment item of a tile with its expected result.
class tbk_item;
  int                id;
  bit                last;
  byte unsigned      query   [$];
  byte unsigned      path    [$];
  longint            penalty;
  bit                overflow;
  int                hold;  // 1 until the store has been full a while, 2 until RELEASE

  // Random path, query mutated from it, and now and then a long random tail.
  function void build(int path_len, int sub_pct, int indel_pct, int tail_len);
    int position;
    query.delete();
    path.delete();
    for (int i = 0; i < path_len; i++) path.push_back($urandom_range(0, 3));
    position = 0;
    while (position < path_len) begin
      int roll;
      roll = $urandom_range(0, 99);
      if (roll < indel_pct) begin
        int length;
        length = $urandom_range(1, 6);
        if ($urandom_range(0, 1)) begin
          for (int i = 0; i < length; i++) query.push_back($urandom_range(0, 3));
        end else begin
          position += length;
        end
      end else if (roll < indel_pct + sub_pct) begin
        query.push_back((path[position] + $urandom_range(1, 3)) % 4);
        position++;
      end else begin
        query.push_back(path[position]);
        position++;
      end
    end
    for (int i = 0; i < tail_len; i++) query.push_back($urandom_range(0, 3));
    if (query.size() == 0 && path.size() == 0) path.push_back($urandom_range(0, 3));
  endfunction

  // Expected penalty and overflow from the reference model.
  function void expect_from(hsl_model_pkg::hsl_model model);
    hsl_model_pkg::hsl_item      item;
    hsl_model_pkg::hsl_cigar_run runs     [$];
    item = new();
    item.q_start = 0;
    item.q_len = query.size();
    item.path_seq = path;
    model.align_item(item, query, runs);
    penalty  = item.penalty;
    overflow = item.overflow;
  endfunction
endclass

// Feeds the items handed to one row: sequence slot first, then the item.
class tbk_row_driver;
  virtual tbk_if vif;
  int            row;
  bit            slot;
  bit            idle;
  bit            holding;
  mailbox #(tbk_item) items;
  int            job_slot;

  function new(virtual tbk_if vif, int row);
    this.vif   = vif;
    this.row   = row;
    this.slot  = 0;
    this.idle  = 1;
    this.holding = 0;
    this.items = new(1);
  endfunction

  task write_side(bit is_path, byte unsigned bases[$]);
    for (int w = 0; w < hsl_unit_pkg::sbuf_words(bases.size()); w++) begin
      @(posedge vif.clk);
      vif.sbuf_we[row]   <= 1'b1;
      vif.sbuf_path[row] <= is_path;
      vif.sbuf_slot[row] <= slot;
      vif.sbuf_addr[row] <= w[3:0];
      vif.sbuf_data[row] <= hsl_unit_pkg::sbuf_word(bases, w);
    end
    @(posedge vif.clk);
    vif.sbuf_we[row] <= 1'b0;
  endtask

  // Keeps a held item off its row until the store has stayed full for a
  // while, RELEASE has been sent, or a cap runs out.
  task hold_back(bit until_release);
    int full_cycles;
    int waited;
    full_cycles = 0;
    waited = 0;
    holding = 1;
    while ((until_release || full_cycles < 300) && !vif.hold_release && waited < 60000) begin
      @(posedge vif.clk);
      waited++;
      if (vif.store_full) full_cycles++;
    end
    holding = 0;
  endtask

  task run();
    forever begin
      tbk_item item;
      items.get(item);
      write_side(1'b0, item.query);
      write_side(1'b1, item.path);
      if (item.hold != 0) hold_back(item.hold == 2);
      @(posedge vif.clk);
      vif.item_valid[row] <= 1'b1;
      vif.item[row] <= hsl_unit_pkg::item_word(
          item.id, 1'b0, item.query.size(), item.path.size(), job_slot, item.last, 0, 0
      );
      do @(posedge vif.clk); while (!vif.item_ready[row]);
      vif.item_valid[row] <= 1'b0;
      slot = !slot;
      idle = 1;
    end
  endtask
endclass

// Splits the tile's CIGAR at item boundaries and checks each share.
class tbk_scoreboard;
  hsl_model_pkg::hsl_model model;
  int errors = 0;
  int items_checked = 0;
  int runs_seen = 0;

  function new(hsl_model_pkg::hsl_model model);
    this.model = model;
  endfunction

  function void fail(string text);
    $display("FAIL: %s", text);
    errors++;
  endfunction

  function longint share_penalty(byte ops[$]);
    longint cost;
    int i;
    cost = 0;
    i = 0;
    while (i < ops.size()) begin
      int j;
      j = i;
      while (j < ops.size() && ops[j] == ops[i]) j++;
      if (ops[i] == hsl_model_pkg::OP_X) cost += model.params.x * (j - i);
      else if (ops[i] == hsl_model_pkg::OP_I || ops[i] == hsl_model_pkg::OP_D)
        cost += model.gap_cost(j - i);
      i = j;
    end
    return cost;
  endfunction

  function void check_tile(tbk_item items[$], logic [49:0] runs[$], logic [48:0] pens[$]);
    byte ops[$];
    int  cursor;

    // RUN STREAM
    foreach (runs[n]) begin
      int op;
      int length;
      op = runs[n][hsl_unit_pkg::HSL_CRUN_OP_LSB+:4];
      length = runs[n][hsl_unit_pkg::HSL_CRUN_LEN_LSB+:hsl_unit_pkg::CRUN_LEN_W];
      if (length == 0) fail($sformatf("run %0d has length 0", n));
      if (runs[n][hsl_unit_pkg::HSL_CRUN_TILE_END_BIT] != (n == runs.size() - 1))
        fail($sformatf("tile end flag on run %0d", n));
      if (n > 0 && runs[n-1][hsl_unit_pkg::HSL_CRUN_OP_LSB+:4] == op)
        fail($sformatf("runs %0d and %0d not merged", n - 1, n));
      for (int b = 0; b < length; b++) ops.push_back(op);
    end
    runs_seen += runs.size();

    // PENALTIES
    if (pens.size() != items.size())
      fail($sformatf("%0d penalties for %0d items", pens.size(), items.size()));

    // SHARES
    cursor = 0;
    foreach (items[n]) begin
      tbk_item it;
      int      q;
      int      p;
      byte     share[$];
      longint  expect_pen;
      it = items[n];
      q  = 0;
      p  = 0;
      while ((q < it.query.size() || p < it.path.size()) && cursor < ops.size()) begin
        byte op;
        op = ops[cursor];
        cursor++;
        share.push_back(op);
        if (op == hsl_model_pkg::OP_EQ || op == hsl_model_pkg::OP_X) begin
          if (q >= it.query.size() || p >= it.path.size()) begin
            fail($sformatf("item %0d: diagonal op past the item end", it.id));
            break;
          end
          if ((op == hsl_model_pkg::OP_EQ) != (it.query[q] == it.path[p]))
            fail($sformatf("item %0d: op %0d at query %0d path %0d", it.id, op, q, p));
          q++;
          p++;
        end else if (op == hsl_model_pkg::OP_I) begin
          if (q >= it.query.size()) begin
            fail($sformatf("item %0d: insertion past the query end", it.id));
            break;
          end
          q++;
        end else if (op == hsl_model_pkg::OP_D) begin
          if (p >= it.path.size()) begin
            fail($sformatf("item %0d: deletion past the path end", it.id));
            break;
          end
          p++;
        end else begin
          fail($sformatf("item %0d: operation code %0d", it.id, op));
          break;
        end
      end
      if (q != it.query.size() || p != it.path.size()) begin
        fail($sformatf("item %0d: consumed %0d/%0d query and %0d/%0d path", it.id, q,
                       it.query.size(), p, it.path.size()));
        return;
      end
      expect_pen = it.penalty;
      if (it.overflow) begin
        foreach (share[b]) begin
          if (share[b] != ((b < it.query.size()) ? hsl_model_pkg::OP_I : hsl_model_pkg::OP_D))
            fail($sformatf("item %0d: overflow share is not I then D", it.id));
        end
      end else begin
        if (share_penalty(share) != it.penalty)
          fail($sformatf("item %0d: CIGAR costs %0d, Gotoh %0d", it.id, share_penalty(share),
                         it.penalty));
      end
      if (n < pens.size()) begin
        int id = pens[n][hsl_unit_pkg::HSL_IPEN_ID_LSB+:16];
        int penalty = pens[n][hsl_unit_pkg::HSL_IPEN_PENALTY_LSB+:hsl_unit_pkg::HSL_IPEN_PENALTY_W];
        bit overflow = pens[n][hsl_unit_pkg::HSL_IPEN_OVERFLOW_BIT];
        if (id != it.id[15:0] || penalty != expect_pen || overflow != it.overflow)
          fail($sformatf("item %0d: penalty record id %0d pen %0d ovf %0d, expected %0d %0d",
                         it.id, id, penalty, overflow, expect_pen, it.overflow));
      end
      items_checked++;
    end
    if (cursor != ops.size()) fail($sformatf("%0d CIGAR bases after the last item", ops.size() - cursor));
  endfunction
endclass

module tb_tbk #(
    parameter int ROWS = 4,
    parameter bit HOLD = 0  // hold one item of most tiles back until the store is full
);
  timeunit 1ns; timeprecision 1ps;
  import hsl_unit_pkg::*;

  localparam int WALKERS = (ROWS + 3) / 4;
  localparam int TILES = 14;
  localparam int WATCHDOG = 3000000;
  localparam int STALL_LIMIT = 200000;  // cycles without a run, penalty, done or end

  logic clk = 1'b0;
  always #0.87 clk = !clk;

  tbk_if vif (.clk(clk));

  // ROWS AND SCRATCHPAD
  logic [         ROWS-1:0] item_valid;
  logic [         ROWS-1:0] item_ready;
  logic [     160*ROWS-1:0] item;
  logic [         ROWS-1:0] sbuf_we;
  logic [         ROWS-1:0] sbuf_path;
  logic [         ROWS-1:0] sbuf_slot;
  logic [       4*ROWS-1:0] sbuf_addr;
  logic [     256*ROWS-1:0] sbuf_data;
  logic [         ROWS-1:0] end_valid;
  logic [         ROWS-1:0] end_ready;
  logic [      78*ROWS-1:0] end_data;
  logic [         ROWS-1:0] row_busy;
  logic [      WALKERS-1:0] tbk_req;
  logic [    4*WALKERS-1:0] tbk_row;
  logic [    3*WALKERS-1:0] tbk_region;
  logic [    7*WALKERS-1:0] tbk_addr;
  logic [      WALKERS-1:0] tbk_rvalid;
  logic [  256*WALKERS-1:0] tbk_rdata;
  logic [      WALKERS-1:0] free_valid;
  logic [    4*WALKERS-1:0] free_row;
  logic [    9*WALKERS-1:0] free_words;
  logic [         ROWS-1:0] ring_live;
  logic [         ROWS-1:0] alloc_valid;
  logic [         ROWS-1:0] alloc_ready;
  logic [         ROWS-1:0] alloc_overflow;
  logic [       8*ROWS-1:0] alloc_words;
  int                       ring_words   [ROWS];  // words allocated and not yet freed

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign item_valid[r] = vif.item_valid[r];
    assign vif.item_ready[r] = item_ready[r];
    assign item[r*160+:160] = vif.item[r];
    assign sbuf_we[r] = vif.sbuf_we[r];
    assign sbuf_path[r] = vif.sbuf_path[r];
    assign sbuf_slot[r] = vif.sbuf_slot[r];
    assign sbuf_addr[r*4+:4] = vif.sbuf_addr[r];
    assign sbuf_data[r*256+:256] = vif.sbuf_data[r];
    assign vif.row_busy[r] = row_busy[r];
    assign ring_live[r] = (ring_words[r] != 0);
  end

  hsl_unit_rows #(
      .ROWS   (ROWS),
      .WALKERS(WALKERS)
  ) u_rows (
      .clk           (clk),
      .rst_n         (vif.rst_n),
      .cmd_job_ctx   ({vif.job_ctx[2], vif.job_ctx[1], vif.job_ctx[0]}),
      .item_valid    (item_valid),
      .item_ready    (item_ready),
      .item          (item),
      .sbuf_we       (sbuf_we),
      .sbuf_path     (sbuf_path),
      .sbuf_slot     (sbuf_slot),
      .sbuf_addr     (sbuf_addr),
      .sbuf_data     (sbuf_data),
      .busy          (row_busy),
      .ed_valid      (),
      .ed_ready      ({ROWS{1'b1}}),
      .ed            (),
      .end_valid     (end_valid),
      .end_ready     (end_ready),
      .end_data      (end_data),
      .alloc_valid   (alloc_valid),
      .alloc_ready   (alloc_ready),
      .alloc_overflow(alloc_overflow),
      .alloc_words   (alloc_words),
      .m_write       (),
      .slot_lost     (),
      .tbk_req       (tbk_req),
      .tbk_row       (tbk_row),
      .tbk_region    (tbk_region),
      .tbk_addr      (tbk_addr),
      .tbk_rvalid    (tbk_rvalid),
      .tbk_rdata     (tbk_rdata),
      .free_valid    (free_valid),
      .free_row      (free_row),
      .free_words    (free_words)
  );

  // RING WORDS
  // Counted at the ports, so the check does not depend on where the ring
  // sits inside the scratchpad.
  initial for (int r = 0; r < ROWS; r++) ring_words[r] = 0;

  always @(posedge clk) begin
    if (vif.rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        if (alloc_valid[r] && alloc_ready[r] && !alloc_overflow[r])
          ring_words[r] += int'(alloc_words[r*8+:8]);
      end
      for (int w = 0; w < WALKERS; w++) begin
        if (free_valid[w]) ring_words[free_row[w*4+:4]] -= int'(free_words[w*9+:9]);
      end
    end
  end

  // TRACEBACK
  hsl_tbk #(
      .ROWS   (ROWS),
      .WALKERS(WALKERS)
  ) u_tbk (
      .clk                (clk),
      .rst_n              (vif.rst_n),
      .cmd_job_ctx        ({vif.job_ctx[2], vif.job_ctx[1], vif.job_ctx[0]}),
      .seq_xcmd           (vif.xcmd),
      .seq_tbk_cmd_valid  (vif.cmd_valid),
      .tbk_seq_cmd_ready  (vif.cmd_ready),
      .tbk_seq_done_valid (vif.done_valid),
      .seq_tbk_done_ready (vif.done_ready),
      .pea_tbk_end_valid  (end_valid),
      .tbk_pea_end_ready  (end_ready),
      .pea_tbk_end        (end_data),
      .pea_tbk_row_busy   (row_busy),
      .tbk_spad_req       (tbk_req),
      .tbk_spad_row       (tbk_row),
      .tbk_spad_region    (tbk_region),
      .tbk_spad_addr      (tbk_addr),
      .spad_tbk_rvalid    (tbk_rvalid),
      .spad_tbk_rdata     (tbk_rdata),
      .tbk_spad_free_valid(free_valid),
      .tbk_spad_free_row  (free_row),
      .tbk_spad_free_words(free_words),
      .tbk_flt_run_valid  (vif.run_valid),
      .flt_tbk_run_ready  (vif.run_ready),
      .tbk_flt_run        (vif.run),
      .tbk_flt_pen_valid  (vif.pen_valid),
      .flt_tbk_pen_ready  (vif.pen_ready),
      .tbk_flt_pen        (vif.pen)
  );

  // MONITOR
  logic [49:0] runs_got[$];
  logic [48:0] pens_got[$];
  int          dones = 0;
  int          cycles = 0;
  int          end_wait_cycles = 0;
  int          busy_cycles = 0;
  int          walk_cycles = 0;
  int          pair_transfers = 0;
  int          walker_cycles = 0;
  int          parallel_cycles = 0;
  int          double_end_cycles = 0;  // cycles in which two or more rows hand over an end
  int          early_takes = 0;
  int          multi_head_cycles = 0;  // cycles in which ends of two or more rows wait at once
  int          items_full_cycles = 0;  // every directory slot of the store taken
  int          pages_full_cycles = 0;  // every page of the store taken
  int          store_items_peak = 0;
  int          full_releases = 0;  // RELEASE taken while the store was full
  bit          finished = 0;

  // STORE STATE
  // A build of one walker has no store, which then reads as empty.
  logic store_items_full;
  logic store_pages_full;
  logic store_empty;
  int   store_items;

  if (WALKERS > 1) begin : g_store_view
    assign store_items_full = (u_tbk.g_store.u_store.dir_valid_q == '1);
    assign store_pages_full = (u_tbk.g_store.u_store.free_q == '0) &&
        !u_tbk.g_store.u_store.spare_valid_q;
    assign store_empty = (u_tbk.g_store.u_store.dir_valid_q == '0) && u_tbk.g_store.u_store.idle;
    assign store_items = $countones(u_tbk.g_store.u_store.dir_valid_q);
  end else begin : g_store_view
    assign store_items_full = 1'b0;
    assign store_pages_full = 1'b0;
    assign store_empty = 1'b1;
    assign store_items = 0;
  end

  assign vif.store_full = store_items_full || store_pages_full;

  hsl_unit_watchdog #(
      .LIMIT      (WATCHDOG),
      .STALL_LIMIT(STALL_LIMIT)
  ) u_watchdog (
      .clk     (clk),
      .progress((vif.run_valid && vif.run_ready) || (vif.pen_valid && vif.pen_ready) ||
                (vif.done_valid && vif.done_ready) || (end_valid & end_ready) != '0),
      .done    (finished)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (vif.rst_n) begin
      if (vif.run_valid && vif.run_ready) begin
        runs_got.push_back(vif.run[0+:HSL_CRUN_W]);
        if (vif.run[HSL_CRUN_W+HSL_CRUN_LEN_LSB+:CRUN_LEN_W] != 0) begin
          runs_got.push_back(vif.run[HSL_CRUN_W+:HSL_CRUN_W]);
          pair_transfers++;
        end
      end
      if (vif.pen_valid && vif.pen_ready) pens_got.push_back(vif.pen);
      if (vif.done_valid && vif.done_ready) dones++;
      for (int r = 0; r < ROWS; r++) begin
        if (end_valid[r] && !end_ready[r]) end_wait_cycles++;
        if (row_busy[r]) busy_cycles++;
      end
      if (!u_tbk.walkers_idle) walk_cycles++;
      for (int w = 0; w < WALKERS; w++) if (!u_tbk.walk_idle[w]) walker_cycles++;
      if ($countones(~u_tbk.walk_idle) > 1) parallel_cycles++;
      if ($countones(end_valid & end_ready) > 1) double_end_cycles++;
      if ($countones(u_tbk.head_valid) > 1) multi_head_cycles++;
      if (vif.cmd_valid && vif.cmd_ready && vif.xcmd[2:0] == 3'd5 && vif.store_full)
        full_releases++;
      if (store_items_full) items_full_cycles++;
      if (store_pages_full) pages_full_cycles++;
      if (store_items > store_items_peak) store_items_peak = store_items;
      // A walker that takes an item other than the one the merger waits for.
      if (u_tbk.item_take && !u_tbk.release_q &&
          u_tbk.pick_end[15:0] != u_tbk.merge_next_id)
        early_takes++;
      vif.run_ready <= ($urandom_range(0, 4) != 0);
      vif.pen_ready <= ($urandom_range(0, 4) != 0);
    end
  end

  // TEST
  localparam int FILL_ANY = 0;
  localparam int FILL_ITEMS = 1;  // one-entry items behind the held one
  localparam int FILL_PAGES = 2;  // items of many runs behind the held one
  localparam int HELD_ITEM = 2;

  hsl_model_pkg::hsl_job_params params    [3];
  hsl_model_pkg::hsl_model      models    [3];
  tbk_row_driver                drivers   [ROWS];
  tbk_scoreboard                boards    [3];
  int                           errors = 0;
  int                           items_total = 0;
  int                           overflows = 0;
  int                           releases = 0;

  function automatic logic [527:0] context_word(hsl_model_pkg::hsl_job_params pen);
    return hsl_unit_pkg::job_context(pen.x, pen.o1, pen.e1, pen.o2, pen.e2);
  endfunction

  task automatic command(logic [2:0] op, int slot);
    @(posedge clk);
    vif.xcmd      <= xcmd_word(op, slot);
    vif.cmd_valid <= 1'b1;
    do @(posedge clk); while (!vif.cmd_ready);
    vif.cmd_valid <= 1'b0;
  endtask

  task automatic wait_dones(int count);
    while (dones < count) @(posedge clk);
  endtask

  function automatic tbk_item make_item(int id, hsl_model_pkg::hsl_model model, int fill = FILL_ANY);
    tbk_item it;
    int      roll;
    it = new();
    it.id = id;
    roll = $urandom_range(0, 99);
    if (fill == FILL_ITEMS && id > HELD_ITEM) begin
      it.build($urandom_range(1, 3), 0, 0, 0);
    end else if (fill == FILL_PAGES && id > HELD_ITEM) begin
      it.build($urandom_range(40, 90), 14, 4, 0);
    end else if (roll < 2) begin
      // a tail past the row's 12-bit lengths now and then
      it.build($urandom_range(1, 30), 5, 2, $urandom_range(0, 1) ? $urandom_range(4096, 70000) :
               2100);
    end else if (roll < 10) begin
      it.build($urandom_range(20, 120), 8, 4, $urandom_range(60, 200));
    end else if (roll < 40) begin
      it.build($urandom_range(1, 12), 10, 5, 0);
    end else if (roll < 85) begin
      it.build($urandom_range(10, 80), $urandom_range(0, 12), $urandom_range(0, 6), 0);
    end else begin
      it.build($urandom_range(80, 400), $urandom_range(0, 6), $urandom_range(0, 3), 0);
    end
    it.expect_from(model);
    return it;
  endfunction

  // Hands items in order to whichever row driver is free first, and waits
  // until every item but a held one is on its row.
  task automatic dispatch(tbk_item items[$], int slot, int count, bit skip_held = 1'b0);
    for (int n = 0; n < count; n++) begin
      int chosen;
      chosen = -1;
      while (chosen < 0) begin
        for (int r = 0; r < ROWS; r++) begin
          if (chosen < 0 && drivers[r].idle) chosen = r;
        end
        if (chosen < 0) @(posedge clk);
      end
      drivers[chosen].idle = 0;
      drivers[chosen].job_slot = slot;
      drivers[chosen].items.put(items[n]);
      @(posedge clk);
    end
    for (int r = 0; r < ROWS; r++) begin
      while (!drivers[r].idle && !(skip_held && drivers[r].holding)) @(posedge clk);
    end
  endtask

  task automatic run_tile(int tile, int slot, int count, int fill = FILL_ANY);
    tbk_item items[$];
    int      start_dones;
    for (int n = 0; n < count; n++) items.push_back(make_item(n, models[slot], fill));
    if (fill != FILL_ANY) items[HELD_ITEM].hold = 1;
    items[count-1].last = 1'b1;
    runs_got.delete();
    pens_got.delete();
    start_dones = dones;
    command(3'd3, slot);
    dispatch(items, slot, count);
    wait_dones(start_dones + 1);
    // ALIGN is answered when it is taken, so the tile ends with its tile-end run.
    while (pens_got.size() < count || runs_got.size() == 0 || !runs_got[$][49]) @(posedge clk);
    repeat (5) @(posedge clk);
    boards[slot].check_tile(items, runs_got, pens_got);
    foreach (items[n]) if (items[n].overflow) overflows++;
    items_total += count;
    $display("tile %0d: %0d items, %0d runs, slot %0d", tile, count, runs_got.size(), slot);
  endtask

  // A tile ended early: some items run, then RELEASE must free everything.
  task automatic run_killed_tile(int tile, int slot, int count, int sent);
    tbk_item items[$];
    int      start_dones;
    for (int n = 0; n < count; n++) items.push_back(make_item(n, models[slot]));
    runs_got.delete();
    pens_got.delete();
    start_dones = dones;
    command(3'd3, slot);
    dispatch(items, slot, sent);
    repeat ($urandom_range(0, 300)) @(posedge clk);
    command(3'd5, slot);
    wait_dones(start_dones + 2);
    repeat (5) @(posedge clk);
    for (int r = 0; r < ROWS; r++) begin
      if (row_busy[r]) begin
        $display("FAIL: row %0d busy after release", r);
        errors++;
      end
    end
    if (ring_live != '0) begin
      $display("FAIL: ring words left after release of tile %0d", tile);
      errors++;
    end
    foreach (pens_got[n]) begin
      if (pens_got[n][HSL_IPEN_ID_LSB+:16] != n) begin
        $display("FAIL: released tile %0d penalty %0d has id %0d", tile, n,
                 pens_got[n][HSL_IPEN_ID_LSB+:16]);
        errors++;
      end
    end
    releases++;
    $display("tile %0d: released after %0d of %0d items, %0d penalties out", tile, sent, count,
             pens_got.size());
  endtask

  // RELEASE while the store is full and the merger waits for the held item.
  // Every item is on a row when RELEASE is sent, as the sequencer ensures,
  // so the held item goes to its row first and RELEASE follows at once.
  task automatic run_held_release_tile(int tile, int slot, int count);
    tbk_item items[$];
    int      start_dones;
    int      full_cycles;
    int      waited;
    bit      handed;
    for (int n = 0; n < count; n++) items.push_back(make_item(n, models[slot], FILL_ITEMS));
    items[HELD_ITEM].build($urandom_range(80, 160), 10, 4, 0);
    items[HELD_ITEM].expect_from(models[slot]);
    items[HELD_ITEM].hold = 2;
    runs_got.delete();
    pens_got.delete();
    start_dones = dones;
    handed = 0;
    command(3'd3, slot);
    fork
      begin
        dispatch(items, slot, count, 1'b1);
        handed = 1;
      end
    join_none
    while (!handed) @(posedge clk);
    full_cycles = 0;
    waited = 0;
    while (full_cycles < 100 && waited < 60000) begin
      @(posedge clk);
      waited++;
      if (vif.store_full) full_cycles++;
    end
    vif.hold_release = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      while (!drivers[r].idle) @(posedge clk);
    end
    command(3'd5, slot);
    wait_dones(start_dones + 2);
    vif.hold_release = 1'b0;
    repeat (5) @(posedge clk);
    if (ring_live != '0 || row_busy != '0) begin
      $display("FAIL: rows busy or ring words left after release of tile %0d", tile);
      errors++;
    end
    if (!store_empty) begin
      $display("FAIL: store not empty after release of tile %0d", tile);
      errors++;
    end
    foreach (pens_got[n]) begin
      if (pens_got[n][HSL_IPEN_ID_LSB+:16] != n) begin
        $display("FAIL: released tile %0d penalty %0d has id %0d", tile, n,
                 pens_got[n][HSL_IPEN_ID_LSB+:16]);
        errors++;
      end
    end
    releases++;
    $display("tile %0d: released after the store was full for %0d cycles, %0d penalties out",
             tile, full_cycles, pens_got.size());
  endtask

  initial begin
    for (int s = 0; s < 3; s++) begin
      params[s] = new();
      models[s] = new(params[s], null);
      boards[s] = new(models[s]);
    end
    params[1].x  = $urandom_range(1, 8);
    params[1].o1 = $urandom_range(0, 10);
    params[1].e1 = $urandom_range(1, 4);
    params[1].o2 = $urandom_range(10, 30);
    params[1].e2 = 1;
    params[2].x  = 2;
    params[2].o1 = 4;
    params[2].e1 = 2;
    params[2].o2 = 12;
    params[2].e2 = 1;
    for (int s = 0; s < 3; s++) vif.job_ctx[s] = context_word(params[s]);

    vif.rst_n      = 1'b0;
    vif.xcmd       = '0;
    vif.cmd_valid  = 1'b0;
    vif.done_ready = 1'b1;
    vif.run_ready  = 1'b1;
    vif.pen_ready  = 1'b1;
    vif.hold_release = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      vif.item_valid[r] = 1'b0;
      vif.item[r]       = '0;
      vif.sbuf_we[r]    = 1'b0;
      vif.sbuf_path[r]  = 1'b0;
      vif.sbuf_slot[r]  = 1'b0;
      vif.sbuf_addr[r]  = '0;
      vif.sbuf_data[r]  = '0;
      drivers[r]        = new(vif, r);
    end
    repeat (5) @(posedge clk);
    vif.rst_n = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      automatic int row = r;
      fork
        drivers[row].run();
      join_none
    end

    for (int t = 0; t < TILES; t++) begin
      int slot;
      slot = t % 3;
      if (HOLD) begin
        case (t % 4)
          1: run_tile(t, slot, 160, FILL_ITEMS);
          2: run_tile(t, slot, 120, FILL_PAGES);
          3: run_held_release_tile(t, slot, 72);
          default: run_tile(t, slot, (t == 0) ? 1 : $urandom_range(10, 40));
        endcase
      end else if (t == 4 || t == 9) run_killed_tile(t, slot, 30, $urandom_range(3, 12));
      else run_tile(t, slot, (t == 0) ? 1 : $urandom_range(10, 40));
    end

    finished = 1;
    for (int s = 0; s < 3; s++) errors += boards[s].errors;
    $display("tbk: %0d items in %0d tiles, %0d overflowed, %0d releases, %0d cycles",
             items_total, TILES, overflows, releases, cycles);
    $display("tbk: %0d walkers, some walker busy %0.1f%% of cycles, each walker %0.1f%% on average",
             WALKERS, 100.0 * walk_cycles / cycles, 100.0 * walker_cycles / (WALKERS * cycles));
    $display("tbk: several walkers busy in %0d cycles, rows waited %0d row-cycles on traceback",
             parallel_cycles, end_wait_cycles);
    $display("tbk: %0d transfers carried two runs", pair_transfers);
    $display("tbk: %0d cycles with ends of two or more rows, %0d with ends of two or more rows queued, %0d items taken ahead of the merger",
             double_end_cycles, multi_head_cycles, early_takes);
    if (ROWS > 1 && multi_head_cycles == 0) begin
      $display("FAIL: ends of two rows never waited at once");
      errors++;
    end
    if (WALKERS > 1 && early_takes == 0) begin
      $display("FAIL: no walker took an item ahead of the merger");
      errors++;
    end
    if (HOLD) begin
      $display("tbk: store full of items in %0d cycles and of pages in %0d cycles, at most %0d items, %0d releases with the store full",
               items_full_cycles, pages_full_cycles, store_items_peak, full_releases);
      if (WALKERS > 1 && (items_full_cycles == 0 || pages_full_cycles == 0 || full_releases == 0)) begin
        $display("FAIL: the held items never filled the store's slots and pages, or no RELEASE met a full store");
        errors++;
      end
    end
    if (pair_transfers == 0) begin
      $display("FAIL: the merger never sent two runs in one transfer");
      errors++;
    end
    if (WALKERS > 1 && parallel_cycles == 0) begin
      $display("FAIL: the walkers never worked at the same time");
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

// Edit-distance item rate and buffer port use of hsl_flt, with the filter unit test's neighbours.
`timescale 1ns / 1ps

module tb_hsl_flt_edit #(
    parameter int ROWS = 16,
    parameter int GLB_ROW_W = 10,
    parameter int LOAD = 0,  // 1 holds the ports, the rows and the results back at random, 2 the ports alone
    parameter int PAIRS = 60,  // bubbles of the rate tile
    parameter int RANDOM_TILES = 12
);

  import hsl_model_pkg::*;
  import tb_hsl_flt_pkg::*;

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int OP_CYCLES = 200000;

  // Reader rate (microarchitecture specification, Edit-distance items)
  localparam real RATE_LIMIT = 2.5;  // cycles per item
  localparam real RATE_SLACK = 0.2;
  localparam int SHARED_GRANT_PCT = 70;

  `include "tb_hsl_flt_dut.svh"
  );

  // PIPELINED BUFFER PORT
  // The word is taken at the grant and returned HSL_GLB_RD_LAT cycles later, so a write
  // granted later never reaches a read granted before it.
  class flt_pipe_buffer extends flt_buffer;
    int due[$];
    bit [255:0] words[$];

    function void sample (bit req, bit we, int addr, bit [255:0] wdata, bit gnt);
      if (!(req && gnt)) return;
      if (!we) begin
        due.push_back(env.cycle + HSL_GLB_RD_LAT - 1);
        words.push_back(word(addr));
        return;
      end
      writes++;
      if (!in_filter_half(addr))
        flt_log::error($sformatf("buffer write at %h outside the filter's half of an IR half", addr));
      if (!in_tile_half(addr))
        flt_log::error($sformatf("buffer write at %h outside the IR half of its tile", addr));
      mem[addr] = wdata;
    endfunction

    function void drive();
      rvalid = (due.size() != 0 && due[0] == env.cycle);
      if (rvalid) begin
        rdata = words.pop_front();
        void'(due.pop_front());
      end else rdata = noise();
    endfunction
  endclass

  // EDIT ACCESSES OF THE EXECUTING TILE
  class edit_port_count;
    int record_reads[int];  // port 2
    int pair_reads[int];  // port 2
    int writer_reads[int];  // port 6
    int pair_writes[int];  // port 6
    int other;  // accesses to the tile's IR half that are none of these
    int outside;  // accesses to other halves, by a writeback in flight
    int accesses;
    int late_results;  // pair result writes of LC still queued when EDIT was taken
    bit read_seen;

    function void clear();
      record_reads.delete();
      pair_reads.delete();
      writer_reads.delete();
      pair_writes.delete();
      other = 0;
      outside = 0;
      accesses = 0;
      late_results = 0;
      read_seen = 0;
    endfunction

    static function void add(ref int counts[int], input int addr);
      if (!counts.exists(addr)) counts[addr] = 0;
      counts[addr]++;
    endfunction
  endclass

  // ENVIRONMENT
  flt_env env;
  flt_gen gen;
  flt_pipe_buffer buffer;
  flt_read_port edit_port;
  flt_pea_model pea;
  flt_gpf_model gpf;
  flt_tbk_model tbk;
  flt_sink sink;
  flt_dma_model dma;
  edit_port_count port;
  bit cmd_fired;
  bit in_edit;
  int item_ready_pct;
  int tile_ready_pct;
  int gc_ready_pct;
  int tiles_run;
  int tiles_counted;
  int edit_item_cycles[$];  // cycle of every edit item handshake of the step in flight
  int edit_issue_cycle;

  // WATCHDOG
  always @(posedge clk) begin
    if (env != null && env.cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", env.cycle);
      $finish;
    end
  end

  // CLOCKED NEIGHBOURS
  initial begin
    forever begin
      @(posedge clk);
      if (env != null && rst_n) begin
        env.cycle++;
        sample_all();
        #1;
        drive_all();
        #1;
        glb_gnt = buffer.grant(glb_req);
        glb_edit_gnt = edit_port.grant(glb_edit_req);
      end
    end
  end

  // Port 2 carries the reader's reads and port 6 the pair writer's accesses.
  function automatic void count_access();
    flt_case c = env.exec;
    int top;
    int pairs;
    if (!in_edit || c == null) return;
    top   = c.ir_base() + c.ir_words / 2;
    pairs = c.pair_list.size();
    if (glb_edit_req && glb_edit_gnt) begin
      port.accesses++;
      port.read_seen = 1;
      if (!c.in_ir_half(glb_edit_addr)) port.outside++;
      else if (glb_edit_addr >= top) edit_port_count::add(port.record_reads, glb_edit_addr);
      else if (glb_edit_addr >= top - pairs) edit_port_count::add(port.pair_reads, glb_edit_addr);
      else port.other++;
    end
    if (!(glb_req && glb_gnt)) return;
    port.accesses++;
    if (!c.in_ir_half(glb_addr)) begin
      port.outside++;
      return;
    end
    if (glb_addr < top && glb_addr >= top - pairs) begin
      if (glb_we && !port.writer_reads.exists(glb_addr)) begin
        // The pair writer reads a word before it writes it, so this is a pair result of LC.
        port.late_results++;
        if (port.read_seen)
          flt_log::error($sformatf("%s: pair result written at %h after the first EDIT read",
                                   c.name, glb_addr));
      end else if (glb_we) begin
        edit_port_count::add(port.pair_writes, glb_addr);
      end else begin
        edit_port_count::add(port.writer_reads, glb_addr);
      end
    end else begin
      port.other++;
    end
  endfunction

  function automatic void sample_all();
    cmd_fired = seq_flt_cmd_valid && flt_seq_cmd_ready;
    count_access();
    buffer.sample(glb_req, glb_we, glb_addr, glb_wdata, glb_gnt);
    edit_port.sample(glb_edit_req, glb_edit_addr, glb_edit_gnt);
    void'(pea.ares.sample(flt_pea_anchor_ready));
    void'(pea.chains.sample(flt_pea_chain_ready));
    void'(pea.gcr.sample(flt_pea_gcr_ready));
    if (flt_pea_gc_valid && pea_flt_gc_ready) pea.on_gci(flt_pea_gc);
    gpf.poll(flt_gpf_chain_count, flt_gpf_chain_closed);
    if (cmd_fired && seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] == HSL_OP_LC) gpf.open = 1;
    void'(gpf.pairs.sample(flt_gpf_pair_ready));
    if (flt_seq_item_valid && seq_flt_item_ready) begin
      if (flt_seq_item[HSL_ITEM_EDIT_BIT]) edit_item_cycles.push_back(env.cycle);
      sink.on_item(flt_seq_item);
    end
    void'(sink.sample_edr(flt_pea_ed_ready));
    void'(tbk.runs.sample(flt_tbk_run_ready));
    void'(tbk.pens.sample(flt_tbk_pen_ready));
    if (flt_dma_wr_req_valid && dma_flt_wr_req_ready) dma.on_req(flt_dma_wr_req);
    void'(dma.done.sample(flt_dma_wr_done_ready));
    if (flt_seq_done_valid && seq_flt_done_ready) env.done_ops.push_back(flt_seq_done_op);
    if (flt_seq_tile_valid && seq_flt_tile_ready) check_tile(flt_seq_tile);
  endfunction

  function automatic void drive_all();
    buffer.drive();
    glb_rvalid = buffer.rvalid;
    glb_rdata  = buffer.rdata;
    edit_port.drive();
    glb_edit_rvalid = edit_port.rvalid;
    glb_edit_rdata  = edit_port.rdata;
    pea.ares.drive();
    pea_flt_anchor_valid = pea.ares.valid;
    pea_flt_anchor = pea.ares.data;
    pea.chains.drive();
    pea_flt_chain_valid = pea.chains.valid;
    pea_flt_chain = pea.chains.data[HSL_CHAIN_W-1:0];
    pea_flt_lc_last = pea.chains.valid && pea.chains.data[HSL_CHAIN_W];
    pea_flt_gc_ready = ($urandom_range(99) < gc_ready_pct);
    pea.gcr.drive();
    pea_flt_gcr_valid = pea.gcr.valid;
    pea_flt_gcr = pea.gcr.data;
    gpf.pairs.drive();
    gpf_flt_pair_valid = gpf.pairs.valid;
    gpf_flt_pair = gpf.pairs.data;
    seq_flt_item_ready = ($urandom_range(99) < item_ready_pct);
    sink.drive_edr();
    pea_flt_ed_valid = sink.edr_valid;
    pea_flt_ed = sink.edr_data;
    tbk.runs.drive();
    tbk_flt_run_valid = tbk.runs.valid;
    tbk_flt_run = tbk.runs.data;
    tbk.pens.drive();
    tbk_flt_pen_valid = tbk.pens.valid;
    tbk_flt_pen = tbk.pens.data;
    dma_flt_wr_req_ready = ($urandom_range(99) < dma.ready_pct);
    dma.tick();
    dma.done.drive();
    dma_flt_wr_done_valid = dma.done.valid;
    dma_wr_done = dma.done.data;
    seq_flt_tile_ready = ($urandom_range(99) < tile_ready_pct);
  endfunction

  // ==========================================================================
  // SEQUENCER MODEL
  // ==========================================================================

  task automatic step();
    @(posedge clk);
    #3;
  endtask

  task automatic issue(int op, flt_case c);
    seq_xcmd = '0;
    seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] = op;
    seq_xcmd[HSL_XCMD_TCTX_LSB+:HSL_TCTX_W] = c.tctx();
    seq_xcmd[HSL_XCMD_STATUS_LSB+:HSL_STATUS_W] = c.status_in;
    seq_flt_cmd_valid = 1'b1;
    do step(); while (!cmd_fired);
    seq_flt_cmd_valid = 1'b0;
    seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] = HSL_OP_RELEASE + 1;
  endtask

  task automatic wait_exec(int op, flt_case c, string what);
    int waited = 0;
    forever begin
      int found = -1;
      foreach (env.done_ops[n]) if (env.done_ops[n] != HSL_OP_WRITEBACK) found = n;
      if (found >= 0) begin
        flt_log::equal(env.done_ops[found], op, {c.name, ": done operation of ", what});
        env.done_ops.delete(found);
        break;
      end
      if (++waited > OP_CYCLES) begin
        $display("FAIL: %s: no done for %s after %0d cycles", c.name, what, OP_CYCLES);
        $finish;
      end
      step();
    end
  endtask

  task automatic run_tile(flt_case c, bit measure);
    int waited = 0;
    while (env.wb_busy[c.parity] != 0) begin
      if (++waited > OP_CYCLES) begin
        $display("FAIL: writeback of IR half %0d never finished", c.parity);
        $finish;
      end
      step();
    end
    cmd_job_ctx[c.slot*HSL_JCTX_W+:HSL_JCTX_W] = c.job();
    buffer.load(c);
    env.exec = c;
    env.lc_done_seen = 0;
    gpf.start(c, 0);
    pea.start_lc(c);
    issue(HSL_OP_LC, c);
    waited = 0;
    while (!pea.lc_idle()) begin
      if (++waited > OP_CYCLES) begin
        $display("FAIL: %s: anchor results or chains never taken", c.name);
        $finish;
      end
      step();
    end
    buffer.scribble(c.anchor_base(), (c.tile_data.anchors.size() + 1) / 2);
    wait_exec(HSL_OP_LC, c, "LC");
    env.lc_done_seen = 1;
    waited = 0;
    while (!gpf.done()) begin
      if (++waited > OP_CYCLES) begin
        $display("FAIL: %s: the path finder never got its last chain", c.name);
        $finish;
      end
      step();
    end

    // EDIT, with the port counted from the command to its done
    repeat (3) step();
    sink.start_edit(c);
    port.clear();
    edit_item_cycles.delete();
    in_edit = 1;
    issue(HSL_OP_EDIT, c);
    edit_issue_cycle = env.cycle;
    wait_exec(HSL_OP_EDIT, c, "EDIT");
    in_edit = 0;
    if (!c.ir_overflow) flt_log::equal(sink.edit_pos, sink.edit_expect.size(), {c.name, ": edit items"});
    check_port(c);
    if (measure) check_rate(c, LOAD == 0);

    repeat (3) step();
    pea.start_gc();
    issue(HSL_OP_GC, c);
    wait_exec(HSL_OP_GC, c, "GC");
    repeat (3) step();
    sink.start_align();
    issue(HSL_OP_ALIGN, c);
    wait_exec(HSL_OP_ALIGN, c, "ALIGN");
    env.exec = null;
    env.wb_busy[c.parity]++;
    if (env.writebacks.size() == 0) dma.start_record();
    env.writebacks.push_back(c);
    issue(HSL_OP_WRITEBACK, c);
    tiles_run++;
  endtask

  function automatic void check_tile(bit [HSL_TRES_W-1:0] tres);
    flt_case c;
    int status;
    if (env.writebacks.size() == 0) begin
      flt_log::error("tile result with no writeback in flight");
      return;
    end
    c = env.writebacks.pop_front();
    env.wb_busy[c.parity]--;
    status = c.ir_overflow ? HSL_REC_IR_OVERFLOW : dma.truncated(c) ? HSL_REC_TRUNCATED : HSL_REC_OK;
    flt_log::equal(tres[HSL_TRES_INDEX_LSB+:16], c.tile, {c.name, ": tile result index"});
    flt_log::equal(tres[HSL_TRES_STATUS_LSB+:8], status, {c.name, ": tile result status"});
    if (env.writebacks.size() != 0) dma.start_record();
  endfunction

  // ==========================================================================
  // PORT USE PER ITEM AND PER PAIR
  // ==========================================================================

  // The reader reads the word of every pair of several paths once and no other pair word. Each
  // item reads its path record once, a pair of more than four paths reads its last record once
  // more, and the pair writer reads and writes the word of every pair of several paths.
  function automatic void check_port(flt_case c);
    int top = c.ir_base() + c.ir_words / 2;
    bit pass_set[7];
    int passes = 0;
    int items = 0;
    int extra = 0;
    int taken = 0;
    string where = $sformatf("%s: EDIT accesses", c.name);
    if (c.ir_overflow) begin
      // A writeback of the other IR half may still be in flight.
      flt_log::equal(port.accesses - port.outside, 0, {where, " of a tile that ended with IR_OVERFLOW"});
      return;
    end
    foreach (c.pair_list[n]) begin
      hsl_pair pair = c.pair_list[n].pair;
      if (pair != null && pair.paths.size() > 1) pass_set[flt_sink::edit_pass(pair.bubble, pair.dq)] = 1;
    end
    foreach (pass_set[p]) passes += pass_set[p];

    foreach (c.pair_list[n]) begin
      flt_pair_slot entry = c.pair_list[n];
      int addr = top - 1 - n;
      bit several = entry.pair != null && entry.pair.paths.size() > 1;
      int reads = port.pair_reads.exists(addr) ? port.pair_reads[addr] : 0;
      int writer_reads = port.writer_reads.exists(addr) ? port.writer_reads[addr] : 0;
      int writes = port.pair_writes.exists(addr) ? port.pair_writes[addr] : 0;
      flt_log::equal(reads, several ? 1 : 0, $sformatf("%s: port 2 reads of pair word %0d", where, n));
      flt_log::equal(writer_reads, several ? 1 : 0, $sformatf("%s: port 6 reads of pair word %0d", where, n));
      flt_log::equal(writes, several ? 1 : 0, $sformatf("%s: writes of pair word %0d", where, n));
      if (!several) continue;
      taken++;
      foreach (entry.addr[p]) begin
        int record_reads = port.record_reads.exists(entry.addr[p]) ? port.record_reads[entry.addr[p]] : 0;
        bit codes = (entry.addr.size() > HSL_PAIR_CODES) && (p == entry.addr.size() - 1);
        flt_log::equal(record_reads, codes ? 2 : 1, $sformatf(
                       "%s: reads of the path record of pair %0d rank %0d", where, n, p));
        items++;
        extra += codes;
      end
    end
    begin
      int record_total = 0;
      bit header[int];
      foreach (c.pair_list[n]) foreach (c.pair_list[n].addr[p]) header[c.pair_list[n].addr[p]] = 1;
      foreach (port.record_reads[a]) begin
        record_total += port.record_reads[a];
        if (!header.exists(a)) flt_log::error($sformatf("%s: record read at %h, not a record header", where, a));
      end
      flt_log::equal(record_total, items + extra, {where, ": path record reads"});
    end
    flt_log::equal(port.other, 0, {where, ": other accesses in the tile's IR half"});
    tiles_counted++;
    $display("%s: %0d pair words, %0d of several paths, %0d items, %0d passes, %0d accesses (%0d outside the half, %0d pair results of LC)",
             where, c.pair_list.size(), taken, items, passes, port.accesses, port.outside,
             port.late_results);
  endfunction

  // ==========================================================================
  // ITEM RATE
  // ==========================================================================

  // Every pair of the rate tile falls in pass 3, so the reader reads each pair word once and
  // the n records of the pair, n + 1 reads for n items on a port that grants every request.
  function automatic void check_rate(flt_case c, bit exact);
    int items = 0;
    int reads = 0;
    int spacing_min = 0;
    int first = edit_item_cycles[0];
    real per_item;
    real best;
    foreach (c.pair_list[n]) begin
      hsl_pair pair = c.pair_list[n].pair;
      if (pair == null || pair.paths.size() < 2) continue;
      items += pair.paths.size();
      reads += pair.paths.size() + 1 + (pair.paths.size() > HSL_PAIR_CODES);
    end
    if (edit_item_cycles.size() != items || items < 2) begin
      flt_log::error($sformatf("%s: %0d edit items, %0d expected", c.name, edit_item_cycles.size(), items));
      return;
    end
    for (int n = 1; n < edit_item_cycles.size(); n++) begin
      int gap = edit_item_cycles[n] - edit_item_cycles[n-1];
      if (n == 1 || gap < spacing_min) spacing_min = gap;
    end
    per_item = real'(edit_item_cycles[$] - first) / (items - 1);
    best = real'(reads) / items;
    $display("%s: %0d items in %0d cycles from the EDIT command, first after %0d cycles", c.name,
             items, edit_item_cycles[$] - edit_issue_cycle, first - edit_issue_cycle);
    $display("%s: %.3f cycles per item (%.3f items per cycle), closest items %0d cycles apart, %.3f at best by the reads",
             c.name, per_item, 1.0 / per_item, spacing_min, best);
    if (per_item > RATE_LIMIT)
      flt_log::error($sformatf("%s: %.3f cycles per item, at most %.1f required", c.name, per_item,
                               RATE_LIMIT));
    if (!exact) return;
    if (spacing_min != 1)
      flt_log::error($sformatf("%s: closest items %0d cycles apart, one item per cycle at best required",
                               c.name, spacing_min));
    if (per_item > best + RATE_SLACK)
      flt_log::error($sformatf("%s: %.3f cycles per item, the specification gives %.3f at best",
                               c.name, per_item, best));
  endfunction

  // A backbone of vertices with an anchor each, joined by listed bubbles whose alleles are
  // chains of one-base vertices, read along the first allele. At K_gc 1 every pair spans one
  // bubble, and its query gap is the first allele's length, so every pair falls in pass 3.
  // Tile place, record address and the parameters every edit-distance tile shares
  function automatic void start_case(flt_case c, string name, int k);
    c.name = name;
    c.tile = gen.tiles;
    c.slot = gen.tiles % 3;
    c.parity = gen.tiles % 2;
    c.record_addr = 40'h20_0000 + gen.tiles * 40'h4000;
    gen.tiles++;
    c.params = new();
    c.params.rows = ROWS;
    c.params.k = k;
    c.params.kgc = 1;
    c.params.min_score = 0;
    c.params.job_tag = $urandom();
  endfunction

  function automatic flt_case bubble_tile(string name, int allele_counts[$], int min_vertices,
                                          int max_vertices, int vertex_bases[$] = {});
    flt_case c = new();
    hsl_bin_graph g = new();
    hsl_tile t = new();
    int entry;
    start_case(c, name, 2);
    entry = gen.new_vertex(g, 20, 20);
    t.query = g.vertices[entry].bases;
    t.add_anchor(entry, 20, t.query.size(), 20);
    foreach (allele_counts[n]) begin
      int exit_vertex = gen.new_vertex(g, 20, 20);
      hsl_bubble bubble = g.add_bubble(entry, exit_vertex, $urandom_range(ROWS - 1));
      for (int a = 0; a < allele_counts[n]; a++) begin
        int allele[$];
        int length = $urandom_range(max_vertices, min_vertices);
        for (int v = 0; v < length; v++) begin
          int bases = (vertex_bases.size() > n) ? vertex_bases[n] : 1;
          int vertex = gen.new_vertex(g, bases, bases);
          allele.push_back(vertex);
          if (a == 0) foreach (g.vertices[vertex].bases[i]) t.query.push_back(g.vertices[vertex].bases[i]);
        end
        g.add_edge(entry, allele[0]);
        for (int v = 1; v < length; v++) g.add_edge(allele[v-1], allele[v]);
        g.add_edge(allele[length-1], exit_vertex);
        bubble.add_path(allele);
      end
      foreach (g.vertices[exit_vertex].bases[b]) t.query.push_back(g.vertices[exit_vertex].bases[b]);
      t.add_anchor(exit_vertex, 20, t.query.size(), 20);
      entry = exit_vertex;
    end
    t.read_id = $urandom();
    t.tile_index = c.tile;
    c.graph = g;
    c.tile_data = t;
    return c;
  endfunction

  // A searched pair at k = 4 whose second path has 302 vertices. That path is not stored but
  // counts toward k, so the pair's records hold ranks 0, 2 and 3 (review finding SG-1).
  function automatic flt_case skipped_rank_tile();
    flt_case c = new();
    hsl_bin_graph g = new();
    hsl_tile t = new();
    int entry;
    int exit_vertex;
    int route[$];
    start_case(c, "skipped_rank", 4);
    c.params.slack = 1000;
    entry = gen.new_vertex(g, 20, 20);
    t.query = g.vertices[entry].bases;
    t.add_anchor(entry, 20, t.query.size(), 20);
    route.push_back(gen.new_vertex(g, 10, 10));
    foreach (g.vertices[route[0]].bases[i]) t.query.push_back(g.vertices[route[0]].bases[i]);
    for (int v = 0; v < 300; v++) route.push_back(gen.new_vertex(g, 1, 1));
    route.push_back(gen.new_vertex(g, 400, 400));
    route.push_back(gen.new_vertex(g, 500, 500));
    exit_vertex = gen.new_vertex(g, 20, 20);
    g.add_edge(entry, route[0]);
    g.add_edge(route[0], exit_vertex);
    g.add_edge(entry, route[1]);
    for (int v = 2; v <= 300; v++) g.add_edge(route[v-1], route[v]);
    g.add_edge(route[300], exit_vertex);
    g.add_edge(entry, route[301]);
    g.add_edge(route[301], exit_vertex);
    g.add_edge(entry, route[302]);
    g.add_edge(route[302], exit_vertex);
    foreach (g.vertices[exit_vertex].bases[b]) t.query.push_back(g.vertices[exit_vertex].bases[b]);
    t.add_anchor(exit_vertex, 20, t.query.size(), 20);
    t.read_id = $urandom();
    t.tile_index = c.tile;
    c.graph = g;
    c.tile_data = t;
    return c;
  endfunction

  // ==========================================================================
  // TEST
  // ==========================================================================

  initial begin
    flt_case cases[$];
    flt_case rate;
    int allele_counts[$];

    env = new();
    gen = new();
    gen.rows = ROWS;
    buffer = new();
    buffer.env = env;
    edit_port = new();
    edit_port.buffer = buffer;
    pea = new();
    pea.env = env;
    gpf = new();
    gpf.env = env;
    gpf.buffer = buffer;
    tbk = new();
    sink = new();
    sink.env = env;
    sink.buffer = buffer;
    sink.tbk = tbk;
    sink.rows = ROWS;
    dma = new();
    dma.env = env;
    dma.buffer = buffer;
    port = new();

    // an always-ready scheduler, ports that always grant and prompt results
    item_ready_pct = 100;
    tile_ready_pct = 100;
    gc_ready_pct = 100;
    buffer.gnt_pct = 100;
    edit_port.gnt_pct = 100;
    sink.edr_max_delay = 2;
    if (LOAD == 1) begin
      item_ready_pct = 50;
      tile_ready_pct = 40;
      gc_ready_pct = 50;
      buffer.gnt_pct = 40;
      edit_port.gnt_pct = 40;
      sink.edr_max_delay = 80;
      gpf.pairs.pct = 50;
      dma.ready_pct = 40;
    end else if (LOAD == 2) begin
      buffer.gnt_pct = SHARED_GRANT_PCT;
      edit_port.gnt_pct = SHARED_GRANT_PCT;
    end

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #3;

    for (int n = 0; n < PAIRS; n++) allele_counts.push_back(2 + n % 3);
    rate = bubble_tile("rate", allele_counts, 5, 12);
    rate.compute();
    begin
      automatic int several = 0;
      foreach (rate.pair_list[n]) begin
        automatic hsl_pair pair = rate.pair_list[n].pair;
        if (pair != null && pair.paths.size() == 2 + n % 3 &&
            flt_sink::edit_pass(pair.bubble, pair.dq) == 3)
          several++;
      end
      flt_log::equal(rate.pair_list.size(), PAIRS, "pair words of the rate tile");
      flt_log::equal(several, PAIRS, "pairs of two to four paths in pass 3 of the rate tile");
    end
    cases.push_back(rate);
    if (LOAD == 1) begin
      flt_case c;
      c = bubble_tile("wide", '{5, 8, 17, 32}, 1, 6);
      cases.push_back(c);
      // two passes on a list shorter than the list credits (review finding SG-2)
      c = bubble_tile("two_passes", '{2, 1, 1, 2}, 1, 1, '{300, 1, 1, 1});
      cases.push_back(c);
      c = skipped_rank_tile();
      c.compute();
      begin
        automatic int ranks[$];
        foreach (c.pair_list[n])
          if (c.pair_list[n].pair != null) foreach (c.pair_list[n].pair.paths[r]) ranks.push_back(c.pair_list[n].pair.paths[r].rank);
        flt_log::equal(ranks.size(), 3, "stored paths of the skipped-rank tile");
        if (ranks.size() == 3) flt_log::equal(ranks[1], 2, "rank of the second stored path");
      end
      cases.push_back(c);
      for (int n = 0; n < RANDOM_TILES; n++) begin
        c = gen.make($sformatf("random_%0d", n), $urandom_range(10, 3), $urandom_range(50, 20));
        cases.push_back(c);
      end
      c = gen.make("ir_overflow", 6, 40);
      c.params.min_score = 0;
      c.compute();
      if (c.rec.chains.size() >= 2) begin
        c.shrink_ir();
        cases.push_back(c);
      end
    end

    foreach (cases[n]) begin
      cases[n].compute();
      run_tile(cases[n], LOAD != 1 && n == 0);
    end
    begin
      automatic int waited = 0;
      while (env.writebacks.size() != 0 && waited++ < OP_CYCLES) step();
      if (env.writebacks.size() != 0) flt_log::error("writebacks still open at the end");
    end

    if (tiles_counted < 1) flt_log::error("no tile had its EDIT accesses counted");
    $display("tb_hsl_flt_edit: %0d tiles, %0d edit items, %0d checks, %0d cycles", tiles_run,
             env.edit_items, flt_log::checks, env.cycle);
    if (flt_log::errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", flt_log::errors);
    $finish;
  end

endmodule

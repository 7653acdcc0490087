// Unit test of hsl_flt against the reference model, with behavioural neighbours.
`timescale 1ns / 1ps

module tb_hsl_flt #(
    parameter int ROWS = 16,
    parameter int GLB_ROW_W = 10,
    parameter int RANDOM_TILES = 16,
    parameter int STRESS = 0,  // 1 holds every neighbour back more often
    parameter int ALIGN_RATE = 0,  // 1 runs only the alignment supply tiles, with ideal neighbours
    parameter int EDGE_TILES = 0,  // 1 runs only the tiles at the edges of the query and of bridges
    parameter int PORT2_RANDOM = 0  // 1 grants 70% of port 2 requests, with random idle data
);

  import hsl_model_pkg::*;
  import tb_hsl_flt_pkg::*;

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int OP_CYCLES = 200000;
  localparam int ORDER_TRIES = 4000;  // tiles drawn to find an anchor pair of one order kind
  localparam real RATE_TARGET = 2.5;  // cycles per alignment item, averaged over a tile
  localparam real RATE_BEST = 1.05;  // cycles per item on the chain at the anchor limit

  `include "tb_hsl_flt_dut.svh"
  );

  // ENVIRONMENT
  flt_env env;
  flt_gen gen;
  flt_buffer buffer;
  flt_read_port edit_port;
  flt_pea_model pea;
  flt_gpf_model gpf;
  flt_tbk_model tbk;
  flt_sink sink;
  flt_dma_model dma;
  bit cmd_fired;
  int tiles_checked;
  int records_by_status[int];
  int item_ready_pct;
  int tile_ready_pct;
  int gc_ready_pct;

  // ALIGNMENT SUPPLY
  // Cycles from the first alignment item offered to the last one taken, per tile.
  longint rate_first;
  longint rate_last;
  int rate_items;
  real align_rate[string];
  longint align_issued;  // cycle of the ALIGN command
  longint align_lead[string];  // cycles from the ALIGN command to the first item
  bit chain_seen;  // a chain of the tile was taken in LC
  int chain_held;  // cycles an offered chain was held back with room in the chain table's queue

  // WATCHDOG
  always @(posedge clk) begin
    if (env != null && env.cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", env.cycle);
      $finish;
    end
  end

  // CLOCKED NEIGHBOURS
  // Handshakes are sampled at the edge, the neighbours drive one time step
  // later and the buffer grant follows the request of the new cycle.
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

  function automatic void sample_all();
    cmd_fired = seq_flt_cmd_valid && flt_seq_cmd_ready;
    buffer.sample(glb_req, glb_we, glb_addr, glb_wdata, glb_gnt);
    edit_port.sample(glb_edit_req, glb_edit_addr, glb_edit_gnt);
    void'(pea.ares.sample(flt_pea_anchor_ready));
    void'(pea.chains.sample(flt_pea_chain_ready));
    void'(pea.gcr.sample(flt_pea_gcr_ready));
    if (flt_pea_gc_valid && pea_flt_gc_ready) pea.on_gci(flt_pea_gc);
    gpf.poll(flt_gpf_chain_count, flt_gpf_chain_closed);
    if (cmd_fired && seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] == HSL_OP_LC) gpf.open = 1;
    void'(gpf.pairs.sample(flt_gpf_pair_ready));
    if (flt_seq_item_valid && seq_flt_item_ready) sink.on_item(flt_seq_item);
    if (cmd_fired && seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] == HSL_OP_ALIGN) align_issued = env.cycle;
    if (pea_flt_chain_valid && flt_pea_chain_ready) chain_seen = 1;
    else if (pea_flt_chain_valid && chain_seen && dut.u_lc.chain_fifo_ready) chain_held++;
    if (flt_seq_item_valid && !flt_seq_item[HSL_ITEM_EDIT_BIT]) begin
      if (rate_first < 0) rate_first = env.cycle;
      if (seq_flt_item_ready) begin
        rate_last = env.cycle;
        rate_items++;
      end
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

  task automatic idle_cycles(int low, int high);
    repeat ($urandom_range(high, low)) step();
  endtask

  task automatic issue(int op, flt_case c);
    seq_xcmd = '0;
    seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] = op;
    seq_xcmd[HSL_XCMD_TCTX_LSB+:HSL_TCTX_W] = c.tctx();
    seq_xcmd[HSL_XCMD_STATUS_LSB+:HSL_STATUS_W] = c.status_in;
    seq_flt_cmd_valid = 1'b1;
    do step(); while (!cmd_fired);
    seq_flt_cmd_valid = 1'b0;
    seq_xcmd = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] = HSL_OP_RELEASE + 1;
  endtask

  // Waits for the done of an execute operation, with the neighbours' own ends.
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
        $display("FAIL: %s: no done for %s after %0d cycles (gc state %0d sent %0d received %0d)",
                 c.name, what, OP_CYCLES, dut.u_gc.sd_state_q, dut.u_gc.sent_q,
                 dut.u_gc.received_q);
        $display("pend_valid %0b gcr_valid %0b items %0d queue %0d", dut.u_gc.pend_valid,
                 pea_flt_gcr_valid, pea.gc_items, pea.gcr.queue.size());
        $finish;
      end
      step();
    end
  endtask

  task automatic wait_until_free(int parity);
    int waited = 0;
    while (env.wb_busy[parity] != 0) begin
      if (++waited > OP_CYCLES) begin
        $display("FAIL: writeback of IR half %0d never finished", parity);
        $finish;
      end
      step();
    end
  endtask

  task automatic run_writeback(flt_case c);
    env.wb_busy[c.parity]++;
    if (env.writebacks.size() == 0) dma.start_record();
    env.writebacks.push_back(c);
    issue(HSL_OP_WRITEBACK, c);
  endtask

  task automatic run_tile(flt_case c);
    int waited;
    wait_until_free(c.parity);
    cmd_job_ctx[c.slot*HSL_JCTX_W+:HSL_JCTX_W] = c.job();
    if (c.header_only()) begin
      // the sequencer asks for these only between tiles
      run_writeback(c);
      return;
    end

    buffer.load(c);
    env.exec = c;
    if (env.writebacks.size() != 0) env.overlapped_writebacks++;
    env.dropped_chains += c.all_chains.size() - c.rec.chains.size();
    if (c.rec.best_list.size() > 1) env.multi_chain_records++;
    if (!c.is_unmapped && !c.rec.flags[FLAG_NO_SECOND]) env.second_scores++;
    // In some tiles the path finder starts only after the filter's LC done,
    // so it reads every chain from the table behind the stream.
    env.lc_done_seen = 0;
    gpf.start(c, c.lag_gpf || ($urandom_range(3) == 0));
    pea.start_lc(c);
    issue(HSL_OP_LC, c);

    // the array releases the anchor half at its own LC done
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
    gpf.hold = 0;
    waited = 0;
    while (!gpf.done()) begin
      if (++waited > OP_CYCLES) begin
        $display("FAIL: %s: the path finder never got its last chain", c.name);
        $finish;
      end
      step();
    end

    idle_cycles(0, 6);
    sink.start_edit(c);
    issue(HSL_OP_EDIT, c);
    wait_exec(HSL_OP_EDIT, c, "EDIT");
    if (!c.ir_overflow)
      flt_log::equal(sink.edit_pos, sink.edit_expect.size(), {c.name, ": edit items"});
    if (!sink.edr_idle()) flt_log::error({c.name, ": EDIT done with results still open"});

    idle_cycles(0, 6);
    pea.start_gc();
    issue(HSL_OP_GC, c);
    wait_exec(HSL_OP_GC, c, "GC");
    if (!c.ir_overflow)
      flt_log::equal(pea.gc_items, c.is_unmapped ? 1 : c.rec.chains.size(), {c.name, ": GC items"});
    if (!pea.gcr.idle() || pea.gc_held.size() != 0)
      flt_log::error({c.name, ": GC done with results not taken"});

    idle_cycles(0, 6);
    sink.start_align();
    rate_first = -1;
    rate_items = 0;
    issue(HSL_OP_ALIGN, c);
    wait_exec(HSL_OP_ALIGN, c, "ALIGN");
    if (rate_items > 0) begin
      align_rate[c.name] = real'(rate_last - rate_first + 1) / rate_items;
      align_lead[c.name] = rate_first - align_issued;
    end
    if (!c.ir_overflow)
      flt_log::equal(sink.align_pos, c.rec.items.size(), {c.name, ": alignment items"});
    if (!tbk.idle()) flt_log::error({c.name, ": ALIGN done with runs or penalties not taken"});
    env.exec = null;

    idle_cycles(0, 4);
    run_writeback(c);
  endtask

  // RELEASE in the middle of ALIGN: the filter answers ALIGN and then
  // RELEASE, lets out only the items already in its walk pipeline and item
  // buffer, drops the runs and penalties still coming, and writes no record
  // for the tile.
  localparam int ALIGN_ITEMS_IN_FLIGHT = 8;

  task automatic run_released_tile(flt_case c, int items_before);
    int waited;
    int items_at_release;
    int items_at_answer;
    int before_pos;
    wait_until_free(c.parity);
    cmd_job_ctx[c.slot*HSL_JCTX_W+:HSL_JCTX_W] = c.job();
    buffer.load(c);
    env.exec = c;
    env.lc_done_seen = 0;
    gpf.start(c, 0);
    pea.start_lc(c);
    issue(HSL_OP_LC, c);
    while (!pea.lc_idle()) step();
    wait_exec(HSL_OP_LC, c, "LC");
    env.lc_done_seen = 1;
    while (!gpf.done()) step();
    sink.start_edit(c);
    issue(HSL_OP_EDIT, c);
    wait_exec(HSL_OP_EDIT, c, "EDIT");
    pea.start_gc();
    issue(HSL_OP_GC, c);
    wait_exec(HSL_OP_GC, c, "GC");
    sink.start_align();
    issue(HSL_OP_ALIGN, c);
    waited = 0;
    while (sink.align_pos < items_before) begin
      if (++waited > OP_CYCLES) begin
        $display("FAIL: %s: only %0d items before RELEASE", c.name, sink.align_pos);
        $finish;
      end
      step();
    end
    before_pos = sink.align_pos;
    issue(HSL_OP_RELEASE, c);
    items_at_release = sink.align_pos;
    wait_exec(HSL_OP_ALIGN, c, "ALIGN after RELEASE");
    wait_exec(HSL_OP_RELEASE, c, "RELEASE");
    items_at_answer = sink.align_pos;
    if (items_at_answer > items_at_release + ALIGN_ITEMS_IN_FLIGHT)
      flt_log::error($sformatf("%s: %0d items after RELEASE", c.name,
                               items_at_answer - items_at_release));
    // traceback drops the run it holds back when it is released itself
    tbk.holding = 0;
    waited = 0;
    while (!tbk.idle()) begin
      if (++waited > OP_CYCLES) begin
        $display("FAIL: %s: runs of a released tile never taken", c.name);
        $finish;
      end
      step();
    end
    repeat (50) step();
    if (sink.align_pos != items_at_answer)
      flt_log::error($sformatf("%s: items made after RELEASE was answered", c.name));
    env.exec = null;
    env.released_tiles++;
    $display("%s: released after %0d of %0d items", c.name, before_pos, c.rec.items.size());
  endtask

  // ==========================================================================
  // ALIGNMENT WALK TILES
  // ==========================================================================

  // A line of vertices read end to end, each with one chain of colinear 5-base anchors one
  // base apart, so that every chain of the best graph chain has the given anchor count.
  function automatic flt_case line_case(string name, int vertices, int anchors_per_chain);
    int counts[$];
    for (int v = 0; v < vertices; v++) counts.push_back(anchors_per_chain);
    return line_case_of(name, counts);
  endfunction

  // The same with a chain of its own length on each vertex.
  function automatic flt_case line_case_of(string name, int counts[$]);
    flt_case c = gen.make(name, 1, 10);
    hsl_bin_graph g = new();
    hsl_tile t = new();
    byte unsigned read[$];
    int offset = 0;
    foreach (counts[v]) begin
      byte unsigned bases[$];
      for (int n = 0; n < 6 * counts[v] + 7; n++) bases.push_back(gen.base());
      void'(g.add_vertex(bases));
      if (v > 0) g.add_edge(v - 1, v);
    end
    foreach (counts[v]) begin
      for (int a = 0; a < counts[v]; a++) t.add_anchor(v, 6 * a + 8, offset + 6 * a + 8, 5);
      foreach (g.vertices[v].bases[n]) read.push_back(g.vertices[v].bases[n]);
      offset += g.length(v);
    end
    t.query = read;
    t.read_id = $urandom();
    t.tile_index = c.tile;
    c.graph = g;
    c.tile_data = t;
    c.params.min_score = 0;
    c.params.kgc = $urandom_range(3, 1);
    return c;
  endfunction

  // Anchors 1 and 2 both take anchor 0 as predecessor, and the chain of the first vertex runs
  // 0, 1, 3, so the walk must follow anchor 3's link to 1 and not the later anchor 2. A second
  // vertex adds a bridge.
  function automatic flt_case shared_pred_case(string name);
    flt_case c = gen.make(name, 1, 10);
    hsl_bin_graph g = new();
    hsl_tile t = new();
    byte unsigned read[$];
    int lengths[2] = '{60, 30};
    foreach (lengths[v]) begin
      byte unsigned bases[$];
      for (int n = 0; n < lengths[v]; n++) bases.push_back(gen.base());
      void'(g.add_vertex(bases));
      foreach (bases[n]) read.push_back(bases[n]);
    end
    g.add_edge(0, 1);
    t.add_anchor(0, 10, 10, 6);
    t.add_anchor(0, 20, 20, 6);
    t.add_anchor(0, 24, 16, 5);
    t.add_anchor(0, 32, 32, 6);
    t.add_anchor(1, 10, 70, 6);
    t.add_anchor(1, 20, 80, 6);
    t.add_anchor(1, 28, 88, 6);
    t.query = read;
    t.read_id = $urandom();
    t.tile_index = c.tile;
    c.graph = g;
    c.tile_data = t;
    c.params.min_score = 0;
    c.params.gamma = 'h100;
    c.params.max_gap = 60;
    return c;
  endfunction

  // The model must chain the first vertex as the case intends.
  function automatic void check_shared_pred(flt_case c);
    c.compute();
    if (c.results.size() != 7 || c.results[1].pred != 0 || c.results[2].pred != 0 ||
        c.results[3].pred != 1 || c.rec.chains.size() != 2 || c.rec.chains[0].end_anchor != 3 ||
        c.rec.chains[0].count != 3 || c.rec.best_list.size() != 2)
      flt_log::error({c.name, ": the model does not chain anchors 0, 1 and 3 past anchor 2"});
  endfunction

  function automatic void check_rates(string names[$]);
    foreach (names[n]) begin
      if (!align_rate.exists(names[n])) begin
        flt_log::error({names[n], ": no alignment item was measured"});
        continue;
      end
      $display("tb_hsl_flt: %s: %0.3f cycles per alignment item", names[n], align_rate[names[n]]);
      flt_log::checks++;
      if (align_rate[names[n]] > RATE_TARGET)
        flt_log::error($sformatf("%s: %0.3f cycles per alignment item, target %0.1f", names[n],
                                 align_rate[names[n]], RATE_TARGET));
    end
  endfunction

  // Chains of 3, 64, 65 anchors and one at the anchor limit, with a buffer that grants every
  // request and a scheduler that takes every item, then a release in the middle of a walk
  // with reads ahead in flight and a tile after it.
  task automatic run_align_rate();
    flt_case rate_cases[$];
    string names[$];
    flt_case c;
    buffer.gnt_pct = 100;
    item_ready_pct = 100;
    tbk.runs.pct = 100;
    tbk.pens.pct = 100;
    rate_cases.push_back(line_case("chains_of_3", 40, 3));
    rate_cases.push_back(line_case("chains_of_64", 4, 64));
    rate_cases.push_back(line_case("chains_of_65", 4, 65));
    rate_cases.push_back(line_case("chain_at_limit", 1, HSL_MAX_ANCHORS));
    rate_cases.push_back(shared_pred_case("shared_pred"));
    begin
      int counts[$] = '{400};
      for (int v = 0; v < 200; v++) counts.push_back(8);
      rate_cases.push_back(line_case_of("long_then_short", counts));
    end
    foreach (rate_cases[n]) begin
      rate_cases[n].compute();
      names.push_back(rate_cases[n].name);
      if (rate_cases[n].name == "shared_pred") check_shared_pred(rate_cases[n]);
      else
        flt_log::equal(rate_cases[n].rec.items.size(), rate_cases[n].tile_data.anchors.size() +
                       rate_cases[n].rec.best_list.size() - 1, {rate_cases[n].name,
                                                                ": items in the model"});
      chain_seen = 0;
      chain_held = 0;
      run_tile(rate_cases[n]);
      // the chain stream never waits for the list walk
      if (rate_cases[n].name == "long_then_short")
        flt_log::equal(chain_held, 0, "long_then_short: cycles with a chain held back in LC");
    end
    check_rates(names);
    foreach (names[n])
    if (align_lead.exists(names[n]))
      $display("tb_hsl_flt: %s: %0d cycles from the ALIGN command to the first item", names[n],
               align_lead[names[n]]);
    if (align_rate.exists("chain_at_limit")) begin
      flt_log::checks++;
      if (align_rate["chain_at_limit"] > RATE_BEST)
        flt_log::error($sformatf("chain_at_limit: %0.3f cycles per item, target %0.2f",
                                 align_rate["chain_at_limit"], RATE_BEST));
    end

    c = line_case("released_long", 4, 65);
    c.compute();
    run_released_tile(c, 100);
    c = line_case("after_release", 6, 3);
    c.compute();
    run_tile(c);
    drain();
    flt_log::equal(tiles_checked, rate_cases.size() + 1, "tile results");
  endtask

  task automatic drain();
    int waited = 0;
    while (env.writebacks.size() != 0) begin
      if (++waited > OP_CYCLES) begin
        $display("FAIL: writebacks still open after %0d cycles", OP_CYCLES);
        $finish;
      end
      step();
    end
    repeat (20) step();
  endtask

  // ==========================================================================
  // EDGE TILES
  // ==========================================================================

  // A line of random vertices with the given lengths and no query or anchors yet.
  function automatic flt_case edge_line(string name, int lengths[$]);
    flt_case c = gen.make(name, 1, 10);
    hsl_bin_graph g = new();
    hsl_tile t = new();
    foreach (lengths[v]) begin
      byte unsigned bases[$];
      for (int n = 0; n < lengths[v]; n++) bases.push_back(gen.base());
      void'(g.add_vertex(bases));
      if (v > 0) g.add_edge(v - 1, v);
    end
    t.read_id = $urandom();
    t.tile_index = c.tile;
    c.graph = g;
    c.tile_data = t;
    c.params.min_score = 0;
    c.params.gamma = 'h100;
    c.params.max_gap = 5000;
    return c;
  endfunction

  function automatic void copy_bases(flt_case c, int vertex, int first, int last);
    for (int n = first; n < last; n++)
    c.tile_data.query.push_back(c.graph.vertices[vertex].bases[n]);
  endfunction

  function automatic void random_bases(flt_case c, int count);
    for (int n = 0; n < count; n++) c.tile_data.query.push_back(gen.base());
  endfunction

  // The model must read each edge tile as it is built: its aligned query range, the chains of
  // the best graph chain, and the one bridge item with its two sides, or none (bridge_q < 0).
  function automatic void check_edge(flt_case c, longint query_start, longint query_end,
                                     int chains, int bridge_q, int bridge_p);
    int bridges = 0;
    string where = {c.name, ": the model"};
    c.compute();
    if (c.is_unmapped) begin
      flt_log::error({where, " leaves the tile unmapped"});
      return;
    end
    flt_log::equal(c.rec.query_start, query_start, {where, "'s query start"});
    flt_log::equal(c.rec.query_end, query_end, {where, "'s query end"});
    flt_log::equal(c.rec.best_list.size(), chains, {where, "'s chain count"});
    foreach (c.rec.items[n]) begin
      if (c.rec.items[n].kind != ITEM_BRIDGE) continue;
      bridges++;
      flt_log::equal(c.rec.items[n].q_len, bridge_q, {where, "'s bridge query length"});
      flt_log::equal(c.rec.items[n].path_seq.size(), bridge_p, {where, "'s bridge path length"});
    end
    flt_log::equal(bridges, bridge_q >= 0, {where, "'s bridge items"});
  endfunction

  // Well-formed tiles whose soft clips or bridge sides are zero. An empty query or an anchor
  // past the query's end is not among them, because such a tile fails BAD_TILE before the
  // filter or has no defined outcome.
  task automatic run_edge_tiles();
    flt_case edges[$];
    flt_case c;

    // the generator's fallback seed on a query of its own span
    c = edge_line("fallback_span", '{12});
    copy_bases(c, 0, 0, 4);
    c.tile_data.add_anchor(0, 4, 4, 4);
    check_edge(c, 0, 4, 1, -1, 0);
    edges.push_back(c);

    c = edge_line("one_base", '{20});
    copy_bases(c, 0, 5, 6);
    c.tile_data.add_anchor(0, 6, 1, 1);
    check_edge(c, 0, 1, 1, -1, 0);
    edges.push_back(c);

    // a chain that ends at the query's end, and one that starts at its first base
    c = edge_line("anchor_at_query_end", '{40});
    random_bases(c, 12);
    copy_bases(c, 0, 0, 20);
    c.tile_data.add_anchor(0, 10, 22, 6);
    c.tile_data.add_anchor(0, 20, 32, 6);
    check_edge(c, 16, 32, 1, -1, 0);
    edges.push_back(c);

    c = edge_line("anchor_at_query_start", '{40});
    copy_bases(c, 0, 10, 30);
    random_bases(c, 9);
    c.tile_data.add_anchor(0, 16, 6, 6);
    c.tile_data.add_anchor(0, 26, 16, 6);
    check_edge(c, 0, 16, 1, -1, 0);
    edges.push_back(c);

    // bridges across one edge with both sides empty, with query bases only, with path bases only
    c = edge_line("empty_bridge", '{20, 20});
    copy_bases(c, 0, 0, 20);
    copy_bases(c, 1, 0, 20);
    c.tile_data.add_anchor(0, 14, 14, 6);
    c.tile_data.add_anchor(0, 20, 20, 6);
    c.tile_data.add_anchor(1, 6, 26, 6);
    c.tile_data.add_anchor(1, 14, 34, 6);
    check_edge(c, 8, 34, 2, -1, 0);
    edges.push_back(c);

    c = edge_line("query_gap_bridge", '{20, 20});
    copy_bases(c, 0, 0, 20);
    random_bases(c, 5);
    copy_bases(c, 1, 0, 20);
    c.tile_data.add_anchor(0, 14, 14, 6);
    c.tile_data.add_anchor(0, 20, 20, 6);
    c.tile_data.add_anchor(1, 6, 31, 6);
    c.tile_data.add_anchor(1, 14, 39, 6);
    check_edge(c, 8, 39, 2, 5, 0);
    edges.push_back(c);

    c = edge_line("path_gap_bridge", '{20, 20});
    copy_bases(c, 0, 0, 15);
    copy_bases(c, 1, 0, 20);
    c.tile_data.add_anchor(0, 9, 9, 6);
    c.tile_data.add_anchor(0, 15, 15, 6);
    c.tile_data.add_anchor(1, 6, 21, 6);
    c.tile_data.add_anchor(1, 14, 29, 6);
    check_edge(c, 3, 29, 2, 0, 5);
    edges.push_back(c);

    // each tile twice, the second time behind neighbours that hold back more
    foreach (edges[n]) run_tile(edges[n]);
    item_ready_pct = 40;
    tile_ready_pct = 30;
    buffer.gnt_pct = 35;
    tbk.runs.pct = 40;
    dma.ready_pct = 30;
    foreach (edges[n]) begin
      flt_case again = edge_line({edges[n].name, "_again"}, '{1});
      again.graph = edges[n].graph;
      again.tile_data.query = edges[n].tile_data.query;
      again.tile_data.anchors = edges[n].tile_data.anchors;
      again.params = edges[n].params;
      again.compute();
      run_tile(again);
    end
    drain();
    flt_log::equal(tiles_checked, 2 * edges.size(), "tile results");
  endtask

  // ==========================================================================
  // TILE RESULTS AND RECORDS
  // ==========================================================================

  function automatic int expected_status(flt_case c);
    if (c.header_only()) return c.status_in;
    if (c.bad_order) return HSL_REC_BAD_ANCHORS;
    if (c.ir_overflow || c.area_overflow) return HSL_REC_IR_OVERFLOW;
    if (c.body_resp >= 2 || c.header_resp >= 2) return HSL_REC_BUS_ERROR;
    if (dma.truncated(c)) return HSL_REC_TRUNCATED;
    return HSL_REC_OK;
  endfunction

  function automatic void check_tile(bit [HSL_TRES_W-1:0] tres);
    flt_case c;
    int status;
    int code = HSL_ERR_NONE;
    int class_code = HSL_CLASS_NONE;
    int words;
    string where;
    if (env.writebacks.size() == 0) begin
      flt_log::error("tile result with no writeback in flight");
      return;
    end
    c = env.writebacks.pop_front();
    env.wb_busy[c.parity]--;
    where  = $sformatf("%s: tile result", c.name);
    status = expected_status(c);
    words  = dma.body_words(c);
    if (words > c.capacity - 2) words = c.capacity - 2;
    if (words < 0) words = 0;
    case (status)
      HSL_REC_CAPACITY: begin
        code = HSL_ERR_CAPACITY;
        class_code = HSL_CLASS_COMPUTE;
      end
      HSL_REC_IR_OVERFLOW: begin
        code = HSL_ERR_IR_OVERFLOW;
        class_code = HSL_CLASS_COMPUTE;
      end
      HSL_REC_BAD_ANCHORS: begin
        code = HSL_ERR_ANCHOR_ORDER;
        class_code = HSL_CLASS_CHECK;
      end
      HSL_REC_BAD_TILE: begin
        code = HSL_ERR_ANCHOR_COUNT;
        class_code = HSL_CLASS_CHECK;
      end
      HSL_REC_TRUNCATED: begin
        code = HSL_ERR_TRUNCATED;
        class_code = HSL_CLASS_RECORD;
      end
      HSL_REC_BUS_ERROR: begin
        if (c.header_only()) begin
          code = (c.load_resp == HSL_RESP_DECERR) ? HSL_ERR_RD_DECERR : HSL_ERR_RD_SLVERR;
          class_code = c.load_class;
        end else begin
          int resp = (c.body_resp >= 2 && words != 0) ? c.body_resp : c.header_resp;
          code = (resp == HSL_RESP_DECERR) ? HSL_ERR_WR_DECERR : HSL_ERR_WR_SLVERR;
          class_code = HSL_CLASS_RECORD;
        end
      end
      default: ;
    endcase
    flt_log::equal(tres[HSL_TRES_SLOT_LSB+:2], c.slot, {where, ": slot"});
    flt_log::equal(tres[HSL_TRES_INDEX_LSB+:16], c.tile, {where, ": index"});
    flt_log::equal(tres[HSL_TRES_STATUS_LSB+:8], status, {where, ": status"});
    flt_log::equal(tres[HSL_TRES_ERR_CODE_LSB+:8], code, {where, ": error code"});
    flt_log::equal(tres[HSL_TRES_ERR_CLASS_LSB+:4], class_code, {where, ": error class"});
    flt_log::equal(tres[HSL_TRES_BYTES_LSB+:32], 64 + 32 * words, {where, ": record bytes"});
    if (!dma.header_seen) flt_log::error({where, ": no header was written"});
    if (dma.pending.size() != 0) flt_log::error({where, ": record writes still open"});
    check_record(c, status);
    if (!records_by_status.exists(status)) records_by_status[status] = 0;
    records_by_status[status]++;
    tiles_checked++;
    if (env.writebacks.size() != 0) dma.start_record();
  endfunction

  function automatic void check_record(flt_case c, int status);
    bit [511:0] header;
    bit [7:0] flags = '0;
    longint base = c.record_addr;
    string where = $sformatf("%s: record", c.name);
    int entries[$];
    int written_words;
    hsl_record rec = c.rec;

    header[255:0]   = dma.word(base);
    header[511:256] = dma.word(base + 32);
    flt_log::equal(int'(header[HSL_RH_READ_ID_LSB+:32]), c.tile_data.read_id, {where, ": read ID"});
    flt_log::equal(header[HSL_RH_STATUS_LSB+:8],
                   c.header_resp >= 2 && !c.header_only() && c.body_resp < 2 ? (dma.truncated(c
                   ) ? HSL_REC_TRUNCATED : HSL_REC_OK) : status, {where, ": status"});
    flt_log::equal(int'(header[HSL_RH_JOB_TAG_LSB+:32]), c.params.job_tag, {where, ": job tag"});
    flt_log::equal(header[HSL_RH_TILE_INDEX_LSB+:16], c.tile, {where, ": tile index"});
    if (c.header_only() || c.ir_overflow || c.area_overflow || c.bad_order) begin
      flt_log::equal(header[HSL_RH_FLAGS_LSB+:8], 0, {where, ": header-only flags"});
      flt_log::equal(header[HSL_RH_PATH_COUNT_LSB+:32], 0, {where, ": header-only path count"});
      flt_log::equal(header[HSL_RH_CIGAR_COUNT_LSB+:32], 0, {where, ": header-only CIGAR count"});
      flt_log::equal(header[HSL_RH_SCORE_LSB+:32], 0, {where, ": header-only score"});
      return;
    end

    flags = rec.flags;
    if (dma.truncated(c) && c.body_resp < 2) flags[FLAG_TRUNCATED] = 1;
    flt_log::equal(header[HSL_RH_FLAGS_LSB+:8], flags, {where, ": flags"});
    flt_log::equal(header[HSL_RH_MAPQ_LSB+:8], rec.mapq, {where, ": mapping quality"});
    flt_log::equal(int'(header[HSL_RH_SCORE_LSB+:32]), rec.score, {where, ": score"});
    flt_log::equal(int'(header[HSL_RH_SECOND_LSB+:32]), rec.second, {where, ": second-best score"});
    flt_log::equal(header[HSL_RH_QUERY_START_LSB+:32], rec.query_start, {where, ": query start"});
    flt_log::equal(header[HSL_RH_QUERY_END_LSB+:32], rec.query_end, {where, ": query end"});
    flt_log::equal(header[HSL_RH_REF_START_LSB+:16], rec.ref_start, {where, ": ref start"});
    flt_log::equal(header[HSL_RH_REF_END_LSB+:16], rec.ref_end, {where, ": ref end"});
    flt_log::equal(header[HSL_RH_PATH_COUNT_LSB+:32], rec.path.size(), {where, ": path count"});
    flt_log::equal(header[HSL_RH_CHAIN_COUNT_LSB+:16], rec.best_list.size(), {where, ": chain count"
                   });
    flt_log::equal(header[HSL_RH_ITEM_COUNT_LSB+:16], rec.items.size(), {where, ": item count"});
    flt_log::equal(header[HSL_RH_PENALTY_LSB+:32], rec.penalty, {where, ": penalty"});
    if (c.is_unmapped) begin
      flt_log::equal(header[HSL_RH_CIGAR_COUNT_LSB+:32], 0, {where, ": CIGAR count"});
      return;
    end

    // body: path entries, CIGAR with its soft clips, zero padding
    foreach (rec.path[n]) entries.push_back(rec.path[n]);
    if (rec.query_start != 0) entries.push_back(int'(rec.query_start << 4) | OP_S);
    foreach (c.run_ops[n]) entries.push_back(int'(c.run_lens[n] << 4) | c.run_ops[n]);
    if (rec.query_end != c.tile_data.query.size())
      entries.push_back(int'((c.tile_data.query.size() - rec.query_end) << 4) | OP_S);
    flt_log::equal(header[HSL_RH_CIGAR_COUNT_LSB+:32], entries.size() - rec.path.size(), {
                   where, ": CIGAR count"});
    written_words = dma.body_words(c);
    if (written_words > c.capacity - 2) written_words = c.capacity - 2;
    if (c.body_resp >= 2) return;
    for (int n = 0; n < written_words * 8; n++) begin
      bit [255:0] word = dma.word(base + 64 + 32 * (n / 8));
      int got = word[(n%8)*32+:32];
      int expected = (n < entries.size()) ? entries[n] : 0;
      if (got != expected) begin
        flt_log::error($sformatf("%s: body entry %0d is %h, expected %h", where, n, got, expected));
        break;
      end
    end
    if (dma.mem.exists((base >> 5) + 2 + written_words))
      flt_log::error({where, ": a word written past the body"});

    // the CIGAR must also cover the query and path by the reference rules
    if (!dma.truncated(c)) begin
      hsl_cigar_run runs[$];
      longint penalty;
      string problem;
      for (int n = rec.path.size(); n < entries.size(); n++) begin
        hsl_cigar_run run = new(entries[n] & 15, entries[n] >>> 4);
        runs.push_back(run);
      end
      problem = c.model.check_cigar(runs, c.tile_data.query, rec, penalty);
      if (problem != "") flt_log::error({where, ": CIGAR ", problem});
      else flt_log::equal(penalty, rec.penalty, {where, ": CIGAR penalty"});
    end
  endfunction

  function automatic bit has_overflowed_path(flt_case c);
    if (c.is_unmapped || c.ir_overflow || c.bad_order) return 0;
    foreach (c.rec.pairs[n])
    if (c.rec.pairs[n].paths.size() > 1)
      foreach (c.rec.pairs[n].edit_overflow[p]) if (c.rec.pairs[n].edit_overflow[p]) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // MAPPING QUALITY PIPELINE ON ITS OWN
  // ==========================================================================

  logic mapq_in_valid = 1'b0;
  logic [23:0] mapq_best = '0;
  logic [23:0] mapq_second = '0;
  logic mapq_out_valid;
  logic [7:0] mapq_value;
  int mapq_expected[$];
  int mapq_checked;
  int mapq_directed;

  hsl_flt_mapq u_mapq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mapq_in_valid),
      .best     (mapq_best),
      .second   (mapq_second),
      .out_valid(mapq_out_valid),
      .mapq     (mapq_value)
  );

  function automatic int mapq_operand(int kind);
    case (kind)
      0: return $urandom_range(8388607);
      1: return $urandom_range(255);
      2: return -$urandom_range(8388607);
      3: return 8388607;
      4: return 0;
      5: return 1 << $urandom_range(22);
      default: return $urandom_range(4096);
    endcase
  endfunction

  function automatic int mapq_with(int s1, int s2, int e, longint r);
    longint q = (60 * longint'(s2) * r + (longint'(1) << (e + 14))) >> (e + 15);
    return (q >= 60) ? 0 : 60 - int'(q);
  endfunction

  // For every table index, operands whose result moves when R[m] is off by
  // one. The second score is placed next to a rounding step of the product.
  function automatic void mapq_sensitive(ref int best[$], ref int second[$]);
    int e = 22;
    longint half = longint'(1) << (e + 14);
    for (int m = 0; m < 256; m++) begin
      int r = flt_ref::reciprocal(m);
      int s1 = (256 + m) << 14;
      bit found_below = 0;
      bit found_above = 0;
      for (int j = 20; j < 59 && !(found_below && found_above); j++) begin
        longint centre = (2 * j * half - half) / (60 * longint'(r));
        for (longint s2 = centre - 3; s2 <= centre + 3; s2++) begin
          int q;
          bit below;
          bit above;
          if (s2 <= 0 || s2 >= s1) continue;
          q = mapq_with(s1, int'(s2), e, r);
          below = !found_below && (q != mapq_with(s1, int'(s2), e, r - 1));
          above = !found_above && (q != mapq_with(s1, int'(s2), e, r + 1));
          if (below || above) begin
            best.push_back(s1);
            second.push_back(int'(s2));
            found_below |= below;
            found_above |= above;
          end
        end
      end
      if (!(found_below && found_above))
        flt_log::error($sformatf("no sensitive mapping quality operands for m = %0d", m));
    end
  endfunction

  task automatic run_mapq_vectors(int best[$], int second[$]);
    foreach (best[n]) begin
      mapq_best = best[n][23:0];
      mapq_second = second[n][23:0];
      mapq_in_valid = 1'b1;
      mapq_expected.push_back(flt_ref::mapq(best[n], second[n]));
      @(posedge clk);
      #1;
    end
    mapq_in_valid = 1'b0;
  endtask

  task automatic run_mapq(int count);
    int best  [$];
    int second[$];
    mapq_sensitive(best, second);
    run_mapq_vectors(best, second);
    mapq_directed = best.size();
    for (int n = 0; n < count; n++) begin
      int s1 = mapq_operand($urandom_range(6));
      int s2 = ($urandom_range(3) == 0) ? s1 - $urandom_range(3) : mapq_operand($urandom_range(6));
      if (s2 > 8388607 || s2 < -8388607) s2 = 0;
      mapq_best = s1[23:0];
      mapq_second = s2[23:0];
      mapq_in_valid = 1'b1;
      mapq_expected.push_back(flt_ref::mapq(s1, s2));
      @(posedge clk);
      #1;
      mapq_in_valid = 1'b0;
      if ($urandom_range(3) == 0) repeat ($urandom_range(3)) @(posedge clk);
      #1;
    end
    repeat (10) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && mapq_out_valid) begin
      if (mapq_expected.size() == 0) begin
        flt_log::error("mapping quality out with nothing in flight");
      end else begin
        flt_log::equal(mapq_value, mapq_expected.pop_front(), "standalone mapping quality");
        mapq_checked++;
      end
    end
  end

  // ==========================================================================
  // TEST
  // ==========================================================================

  initial begin
    flt_case cases[$];
    flt_case c;
    int body_errors[2];

    env = new();
    gen = new();
    gen.rows = ROWS;
    buffer = new();
    buffer.env = env;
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
    edit_port = new();
    edit_port.buffer = buffer;
    edit_port.gnt_pct = 100;
    if (PORT2_RANDOM) begin
      edit_port.gnt_pct = 70;
      edit_port.noisy_idle = 1;
    end

    item_ready_pct = STRESS ? 40 : 80;
    tile_ready_pct = STRESS ? 30 : 70;
    gc_ready_pct = STRESS ? 40 : 80;
    if (STRESS) begin
      buffer.gnt_pct = 35;
      edit_port.gnt_pct = 35;
      pea.ares.pct = 40;
      pea.chains.pct = 40;
      pea.gcr.pct = 40;
      gpf.chain_ready_pct = 30;
      gpf.pairs.pct = 40;
      tbk.runs.pct = 40;
      tbk.pens.pct = 40;
      dma.ready_pct = 30;
      dma.max_delay = 150;
      sink.edr_max_delay = 120;
    end

    // reset with the inputs idle
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #3;

    if (ALIGN_RATE) begin
      run_align_rate();
      $display("tb_hsl_flt: %0d tiles, %0d checks, %0d cycles", tiles_checked, flt_log::checks,
               env.cycle);
      if (flt_log::errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", flt_log::errors);
      $finish;
    end

    if (EDGE_TILES) begin
      run_edge_tiles();
      $display("tb_hsl_flt: %0d tiles, %0d checks, %0d cycles", tiles_checked, flt_log::checks,
               env.cycle);
      if (flt_log::errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", flt_log::errors);
      $finish;
    end

    fork
      run_mapq(3000);
    join_none

    // directed tiles
    c = gen.make("line", 0, 40);
    cases.push_back(c);
    c = gen.make("bubbles", 5, 35);
    cases.push_back(c);
    c = gen.make("unmapped", 3, 30);
    c.params.min_score = 64'sd1 << 28;
    cases.push_back(c);
    begin
      int tries;
      bit found;
      tries = 0;
      found = 0;
      do begin
        c = gen.make("truncated", 5, 40);
        c.capacity = 3;
        c.compute();
        found = !c.is_unmapped && !c.bad_order && !c.ir_overflow &&
            c.record_body_words() > c.capacity - 2;
      end while (!found && ++tries < ORDER_TRIES);
      if (!found) flt_log::error("no tile whose record body passes one word");
      else cases.push_back(c);
    end
    // A tile that writes no body (an unmapped one) would never see its body
    // error, so the body error cases are drawn until the record has a body.
    body_errors = '{HSL_RESP_SLVERR, HSL_RESP_DECERR};
    foreach (body_errors[e]) begin
      int tries;
      bit found;
      tries = 0;
      found = 0;
      do begin
        c = gen.make(e == 0 ? "body_slverr" : "body_decerr", 4, 40);
        c.body_resp = body_errors[e];
        c.compute();
        found = !c.is_unmapped && !c.bad_order && !c.ir_overflow && c.record_body_words() > 0;
      end while (!found && ++tries < ORDER_TRIES);
      if (!found) flt_log::error("no tile whose record has a body");
      else cases.push_back(c);
    end
    c = gen.make("header_slverr", 4, 40);
    c.header_resp = HSL_RESP_SLVERR;
    cases.push_back(c);
    begin
      int tries;
      bit found;
      tries = 0;
      found = 0;
      do begin
        c = gen.make("overflowed_bridges", 6, 35);
        c.overflow_pct = 40;
        c.compute();
        found = has_overflowed_path(c);
      end while (!found && ++tries < ORDER_TRIES);
      if (!found) flt_log::error("no tile with an overflowed edit-distance path");
      else cases.push_back(c);
    end
    c = gen.make("ir_overflow_run", 6, 40);
    c.params.min_score = 0;
    cases.push_back(c);
    cases.push_back(gen.header_only("capacity", HSL_REC_CAPACITY));
    cases.push_back(gen.header_only("ir_overflow", HSL_REC_IR_OVERFLOW));
    c = gen.header_only("query_decerr", HSL_REC_BUS_ERROR);
    c.load_resp = HSL_RESP_DECERR;
    c.load_class = HSL_CLASS_QUERY;
    cases.push_back(c);
    c = gen.header_only("anchor_slverr", HSL_REC_BUS_ERROR);
    c.load_resp = HSL_RESP_SLVERR;
    c.load_class = HSL_CLASS_ANCHOR;
    cases.push_back(c);
    cases.push_back(gen.header_only("bad_anchors", HSL_REC_BAD_ANCHORS));
    cases.push_back(gen.header_only("bad_tile", HSL_REC_BAD_TILE));
    c = shared_pred_case("shared_pred");
    check_shared_pred(c);
    cases.push_back(c);
    cases.push_back(line_case("chains_of_3", 12, 3));
    cases.push_back(line_case("chains_of_64", 2, 64));
    cases.push_back(line_case("chains_of_65", 2, 65));

    // anchors out of order inside a buffer word and across two, and a
    // shared vertex that keeps the order
    for (int kind = 0; kind < 4; kind++) begin
      for (int across = 0; across < 2; across++) begin
        int tries;
        bit found;
        tries = 0;
        do begin
          c = gen.make($sformatf("anchor_order_%0d_%0d", kind, across), $urandom_range(6, 2),
                       $urandom_range(60, 30));
          found = c.edit_order(kind, across);
        end while (!found && ++tries < ORDER_TRIES);
        if (!found)
          flt_log::error($sformatf("no anchor pair of order kind %0d in %0d tiles", kind, tries));
        else cases.push_back(c);
      end
    end

    // random tiles
    for (int n = 0; n < RANDOM_TILES; n++) begin
      c = gen.make($sformatf("random_%0d", n), $urandom_range(8, 1), $urandom_range(50, 15));
      if ($urandom_range(5) == 0) c.overflow_pct = 30;
      if ($urandom_range(7) == 0) c.capacity = $urandom_range(8, 3);
      cases.push_back(c);
    end

    // a tile released during ALIGN, and the next tile after it
    for (int n = 0; n < 3; n++) begin
      c = gen.make($sformatf("released_%0d", n), $urandom_range(6, 3), $urandom_range(50, 30));
      c.compute();
      if (c.is_unmapped || c.ir_overflow || c.rec.items.size() < 4) continue;
      run_released_tile(c, $urandom_range(c.rec.items.size() - 2, 1));
    end
    if (env.released_tiles == 0) flt_log::error("no tile was released during ALIGN");

    // a record area that just fits and one a word short, an unmapped tile
    // whose links reach past the top of the lower half, and a path finder
    // that reads a long chain table after the filter's LC done
    for (int short_words = 0; short_words < 2; short_words++) begin
      int tries;
      bit found;
      tries = 0;
      found = 0;
      do begin
        c = gen.make(short_words ? "record_area_full" : "record_area_fit", $urandom_range(4, 2),
                     $urandom_range(50, 30));
        c.compute();
        if (!c.is_unmapped && !c.bad_order) found = c.size_record_area(c.record_body_words(), short_words);
      end while (!found && ++tries < ORDER_TRIES);
      if (!found) flt_log::error("no tile whose pair list fits below its record area");
      else cases.push_back(c);
    end
    c = gen.make("unmapped_full", 3, 30);
    c.params.min_score = 64'sd1 << 28;
    c.compute();
    c.ir_words = 2 * (((c.tile_data.anchors.size() + 3) / 4 + 1) / 2);
    cases.push_back(c);
    c = gen.make("lagging", 8, 60);
    c.lag_gpf = 1;
    cases.push_back(c);
    begin
      int tries;
      bit found;
      tries = 0;
      found = 0;
      do begin
        c = gen.make("second_best", $urandom_range(8, 3), $urandom_range(60, 30));
        c.compute();
        found = !c.is_unmapped && !c.bad_order && !c.rec.flags[FLAG_NO_SECOND];
      end while (!found && ++tries < ORDER_TRIES);
      if (!found) flt_log::error("no tile with a second-best score");
      else cases.push_back(c);
    end

    foreach (cases[n]) begin
      cases[n].compute();
      if (cases[n].name == "ir_overflow_run") begin
        if (cases[n].rec.chains.size() < 2)
          flt_log::error("the IR overflow tile kept fewer than two chains");
        cases[n].shrink_ir();
      end
      run_tile(cases[n]);
    end
    if (gpf.lagged_chains == 0) flt_log::error("the path finder never read a chain after LC done");
    $display("tb_hsl_flt: %0d chains read by the path finder after the filter's LC done",
             gpf.lagged_chains);
    drain();

    // coverage of the run
    if (!records_by_status.exists(HSL_REC_TRUNCATED))
      flt_log::error("no record was truncated at its capacity");
    if (mapq_directed < 512 || mapq_checked < 3000 + mapq_directed)
      flt_log::error($sformatf("only %0d mapping qualities checked", mapq_checked));
    flt_log::equal(tiles_checked, cases.size(), "tile results");
    flt_log::equal(env.done_ops.size(), cases.size(), "writeback dones");
    foreach (env.done_ops[n])
    flt_log::equal(env.done_ops[n], HSL_OP_WRITEBACK, "operation of a writeback done");

    if (env.edit_items < 10) flt_log::error($sformatf("only %0d edit items", env.edit_items));
    if (env.overflowed_results == 0) flt_log::error("no overflowed edit-distance result");
    if (env.bridge_items < 5) flt_log::error($sformatf("only %0d bridge items", env.bridge_items));
    if (env.multi_chain_records < 3) flt_log::error("too few records with several chains");
    if (env.second_scores < 3) flt_log::error("too few records with a second-best score");
    if (env.dropped_chains == 0) flt_log::error("no chain fell below the minimum score");
    if (tbk.pairs == 0) flt_log::error("traceback never sent two runs in one transfer");
    if (env.overlapped_writebacks == 0) flt_log::error("no writeback overlapped the next tile");
    $display(
        "tb_hsl_flt: %0d edit items (%0d overflowed), %0d bridge items, %0d multi-chain records",
        env.edit_items, env.overflowed_results, env.bridge_items, env.multi_chain_records);
    $display("tb_hsl_flt: %0d second-best scores, %0d dropped chains, %0d overlapped writebacks",
             env.second_scores, env.dropped_chains, env.overlapped_writebacks);
    $display("tb_hsl_flt: %0d tiles, %0d checks, %0d mapping qualities, %0d cycles", tiles_checked,
             flt_log::checks, mapq_checked, env.cycle);
    if (flt_log::errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", flt_log::errors);
    $finish;
  end

endmodule

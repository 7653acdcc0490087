// End-to-end tests of errors, abort, reset, capacity and traffic, run by top_error_tests.sv.
package hsl_top_error_tests_pkg;
  import hsl_model_pkg::*;
  import hsl_tb_pkg::*;
  import hsl_top_tests_pkg::*;
  import hsl_top_counter_pkg::*;

  // REGISTERS AND CODES
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_FATAL = 12'h018;
  localparam bit [11:0] REG_SQ_HEAD = 12'h030;
  localparam bit [11:0] REG_CQ_HEAD = 12'h04C;
  localparam bit [11:0] REG_CQ_TAIL = 12'h050;
  localparam bit [11:0] REG_ABORT = 12'h060;
  localparam bit [11:0] REG_ABORT_STATUS = 12'h064;
  localparam bit [11:0] REG_PRF_CTRL = 12'h070;

  localparam int JOB_BUS_ERROR = 3;
  localparam int JOB_ABORTED = 4;
  localparam int JOB_BAD_DESC = 8;
  localparam int ERR_K_RANGE = 8'h01;
  localparam int ERR_SPLIT_SUM = 8'h02;
  localparam int ERR_ZERO_SIZE = 8'h03;
  localparam int ERR_KGC_RANGE = 8'h06;
  localparam int ERR_BIN_FORMAT = 8'h07;
  localparam int ERR_ALIGN = 8'h08;
  localparam int ERR_PENALTY = 8'h0A;
  localparam int ERR_ABORTED = 8'h30;
  localparam int CLASS_NONE = 0;
  localparam int CLASS_TILE_DESC = 2;
  localparam int CLASS_TOPOLOGY = 5;
  localparam int CLASS_RECORD = 6;
  localparam int CLASS_CHECK = 8;

  localparam int PRF_ANCHORS = 36;
  localparam int PRF_LC_CYCLES = 37;
  localparam int PRF_ALIGN_CYCLES = 38;
  localparam int PRF_EDIT_CYCLES = 39;

  // PHASES OF A TILE
  typedef enum int {
    PHASE_LOAD,
    PHASE_CHAIN,
    PHASE_GRAPH_CHAIN,
    PHASE_EDIT,
    PHASE_ALIGN,
    PHASE_WRITEBACK,
    PHASE_COMPLETION
  } phase_e;

  function automatic string phase_name(int phase);
    string names[7] = '{"load", "chaining", "graph chaining", "edit distance", "alignment",
                        "writeback", "completion"};
    return names[phase];
  endfunction

  // ==========================================================================
  // SHARED STEPS
  // ==========================================================================

  function automatic hsl_job_params copy_params(hsl_job_params source);
    hsl_job_params params = new();
    params.gamma = source.gamma;
    params.max_gap = source.max_gap;
    params.x = source.x;
    params.o1 = source.o1;
    params.e1 = source.e1;
    params.o2 = source.o2;
    params.e2 = source.e2;
    params.k = source.k;
    params.kgc = source.kgc;
    params.factor = source.factor;
    params.slack = source.slack;
    params.min_score = source.min_score;
    params.rho_c = source.rho_c;
    params.rho_p = source.rho_p;
    params.rows = source.rows;
    return params;
  endfunction

  // A job on a graph with reads sampled along it, not yet placed.
  function automatic hsl_tb_job reads_job(hsl_tb_env env, hsl_job_params params,
                                          hsl_bin_graph graph, int tiles, int min_read,
                                          int max_read);
    hsl_tb_read_gen read_gen = new(env.random);
    hsl_tb_job job = env.new_job(copy_params(params), graph);
    for (int t = 0; t < tiles; t++) begin
      hsl_tb_read read = read_gen.sample(graph, env.random.range(min_read, max_read),
                                         32'h1000 * job.tag + t);
      job.add_tile(read.tile);
    end
    return job;
  endfunction

  // A job naming the placed image of another job, with the same split.
  function automatic hsl_tb_job same_image_job(hsl_tb_env env, hsl_tb_job source, int tiles,
                                               int min_read, int max_read);
    hsl_tb_job job = reads_job(env, source.params, source.graph, tiles, min_read, max_read);
    job.bin_address = source.bin_address;
    job.bin_size = source.bin_size;
    job.generation = source.generation;
    job.anchor_banks = source.anchor_banks;
    job.ir_banks = source.ir_banks;
    job.seq_banks = source.seq_banks;
    job.topo_banks = source.topo_banks;
    job.place(env.mem, env.alloc, env.monitor, 1);
    return job;
  endfunction

  // On the small build, a split with eight IR banks per half keeps the path
  // records of random tiles clear of the known IR overflow of the path finder.
  function automatic void roomy_split(hsl_tb_env env, hsl_tb_job job);
    if (env.rows < 16) begin
      job.anchor_banks = 2;
      job.ir_banks = 8;
      job.seq_banks = 2;
      job.topo_banks = 4;
      job.params.ir_banks = 8;
    end
  endfunction

  // Shortest source-to-sink sequence of a generated bin. Vertex IDs are topological.
  function automatic longint shortest_haplotype(hsl_bin_graph graph);
    longint distance[$];
    longint shortest = -1;
    foreach (graph.vertices[v]) distance.push_back(-1);
    distance[0] = graph.length(0);
    foreach (graph.vertices[v]) begin
      if (distance[v] < 0) continue;
      if (graph.vertices[v].edges.size() == 0 && (shortest < 0 || distance[v] < shortest))
        shortest = distance[v];
      foreach (graph.vertices[v].edges[e]) begin
        int successor = graph.vertices[v].edges[e];
        longint through = distance[v] + graph.length(successor);
        if (distance[successor] < 0 || through < distance[successor])
          distance[successor] = through;
      end
    end
    return shortest;
  endfunction

  // A bin whose every haplotype holds a whole read, so no read is cut short.
  function automatic hsl_bin_graph long_bin(hsl_tb_env env, hsl_tb_bin_knobs knobs,
                                            int read_length);
    localparam int GROWTH_STEPS = 40;
    hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
    hsl_bin_graph graph;
    knobs.bubbles = read_length / 60 + 1;
    for (int step = 0; step < GROWTH_STEPS; step++) begin
      graph = graph_gen.build(knobs);
      if (shortest_haplotype(graph) >= read_length) return graph;
      knobs.bubbles += knobs.bubbles / 8 + 1;
    end
    $fatal(1, "no bin of up to %0d bubbles holds %0d bases on every haplotype", knobs.bubbles,
           read_length);
    return null;
  endfunction

  function automatic void set_split(hsl_tb_job job, int anchor_banks, int ir_banks,
                                    int seq_banks, int topo_banks);
    job.anchor_banks = anchor_banks;
    job.ir_banks = ir_banks;
    job.seq_banks = seq_banks;
    job.topo_banks = topo_banks;
    job.params.ir_banks = ir_banks;
  endfunction

  function automatic bit in_job_loads(hsl_tb_job job, longint address);
    foreach (job.tiles[t]) begin
      if (address >= job.anchor_address[t] && address < job.anchor_address[t]
          + 16 * job.tiles[t].anchors.size() + 32)
        return 1;
      if (address >= job.query_address[t] && address < job.query_address[t]
          + (job.tiles[t].query.size() + 3) / 4 + 32)
        return 1;
    end
    return 0;
  endfunction

  function automatic bit in_job_records(hsl_tb_job job, longint address);
    foreach (job.tiles[t])
    if (address >= job.record_address[t] && address < job.record_address[t] + job.record_slot[t])
      return 1;
    return 0;
  endfunction

  // Waits until the block is seen in the given phase of one of the job's tiles.
  // Memory phases are taken from the port, compute phases from the filter's
  // command port, where hsl_tb_phase_probe sees every operation taken. Returns
  // 0 on a time-out.
  task automatic wait_phase(hsl_tb_env env, hsl_tb_job job, phase_e phase, longint timeout_cycles,
                            output bit seen);
    localparam int OP_LC = 0;
    localparam int OP_GC = 1;
    localparam int OP_EDIT = 2;
    localparam int OP_ALIGN = 3;
    longint start = env.ctrl.cycle;
    int op;
    longint taken;
    case (phase)
      PHASE_CHAIN: op = OP_LC;
      PHASE_GRAPH_CHAIN: op = OP_GC;
      PHASE_EDIT: op = OP_EDIT;
      default: op = OP_ALIGN;
    endcase
    taken = hsl_tb_phase_pkg::taken[op];
    seen  = 0;
    while (env.ctrl.cycle - start < timeout_cycles) begin
      @(posedge env.ctrl.clk);
      case (phase)
        PHASE_LOAD:
        seen = env.axi.arvalid === 1'b1 && env.axi.arready === 1'b1
            && in_job_loads(job, env.axi.araddr);
        PHASE_WRITEBACK:
        seen = env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1
            && in_job_records(job, env.axi.awaddr);
        PHASE_COMPLETION:
        seen = env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1
            && env.axi.awaddr >= env.host.cq_base
            && env.axi.awaddr < env.host.cq_base + 32 * env.host.cq_entries();
        default: seen = hsl_tb_phase_pkg::taken[op] != taken;
      endcase
      if (seen) begin
        hsl_tb_cover_points::phase = phase;
        return;
      end
    end
  endtask

  task automatic abort(hsl_tb_env env, int sq_index);
    env.regs.write_ok(REG_ABORT, 32'h8000_0000 | sq_index);
    hsl_tb_cover_points::add_abort();
  endtask

  // Waits for the next completion and checks it as the job expects.
  task automatic collect_one(hsl_tb_env env, hsl_tb_job job, string name,
                             longint timeout_cycles = 1_000_000);
    env.collect('{job}, name, timeout_cycles);
  endtask

  // COMPLETION WRITE ERRORS
  localparam longint HALT_WATCH_CYCLES = 20_000;  // from the failed B
  localparam longint HALT_QUIET_CYCLES = 5_000;  // from the last read
  localparam longint HALT_WATCH_LIMIT = 100_000;

  task automatic wait_failed_b(hsl_tb_env env, int entry, bit [1:0] resp, string where,
                               longint timeout_cycles, output hsl_tb_write_event failed);
    longint address = env.cq_base + 32 * entry;
    longint start = env.ctrl.cycle;
    failed = null;
    while (failed == null && env.ctrl.cycle - start < timeout_cycles) begin
      @(posedge env.ctrl.clk);
      foreach (env.monitor.write_events[n])
      if (env.monitor.write_events[n].address == address
          && env.monitor.write_events[n].b_cycle >= 0)
        failed = env.monitor.write_events[n];
    end
    hsl_tb_log::check(failed != null, $sformatf("%s: no B for completion entry %0d", where,
                                                entry));
    if (failed == null) return;
    hsl_tb_log::equal(failed.resp, resp, $sformatf("%s: response of completion entry %0d",
                                                   where, entry));
    $display("%s: completion entry %0d AW at cycle %0d, failed B at cycle %0d", where, entry,
             failed.aw_cycle, failed.b_cycle);
  endtask

  // From the failed B: the fatal state, irq held, and no AW of any kind
  // offered, including one still waiting at the end. SQ_HEAD must end
  // between sq_head_low and sq_head_high.
  task automatic watch_halt(hsl_tb_env env, hsl_tb_write_event failed, int cq_tail,
                            int sq_head_low, int sq_head_high, string where);
    longint last_read;
    longint irq_low = 0;
    bit [31:0] data = 0;
    int late = 0;
    string first = "";

    for (int n = 0; n < 100 && !data[1]; n++) env.regs.read_ok(REG_STATUS, data);
    hsl_tb_log::check(data[1], {where, ": STATUS.FATAL not set after the failed completion B"});
    env.regs.expect_reg(REG_FATAL, 2, "FATAL code after a completion write error");
    env.regs.read_ok(REG_IRQ_STATUS, data);
    hsl_tb_log::check(data[1], {where, ": IRQ_STATUS.FATAL not set"});
    env.regs.expect_reg(REG_CQ_TAIL, cq_tail, "CQ_TAIL at the entry whose write failed");
    last_read = env.monitor.cycle;
    while (env.monitor.cycle < failed.b_cycle + HALT_WATCH_CYCLES
           || (env.monitor.cycle < last_read + HALT_QUIET_CYCLES
               && env.monitor.cycle < failed.b_cycle + HALT_WATCH_LIMIT)) begin
      @(posedge env.ctrl.clk);
      if (env.axi.arvalid === 1'b1) last_read = env.monitor.cycle;
      if (env.axil.irq !== 1'b1) irq_low++;
    end
    hsl_tb_log::equal(irq_low, 0, {where, ": cycles with irq low after FATAL"});

    foreach (env.monitor.write_events[n]) begin
      hsl_tb_write_event entry = env.monitor.write_events[n];
      if (entry.offer_cycle <= failed.b_cycle) continue;
      $display("%s: AW of class %0d at %h, %0d beats, offered at cycle %0d", where,
               env.monitor.class_of(entry.address), entry.address, entry.beats,
               entry.offer_cycle);
      if (late++ == 0)
        first = $sformatf("the first of class %0d at cycle %0d",
                          env.monitor.class_of(entry.address), entry.offer_cycle);
    end
    if (env.monitor.aw_offered > failed.b_cycle) begin
      $display("%s: AW at %h offered from cycle %0d and not taken", where, env.axi.awaddr,
               env.monitor.aw_offered);
      if (late++ == 0)
        first = $sformatf("the first at cycle %0d, not taken", env.monitor.aw_offered);
    end
    hsl_tb_log::check(late == 0, $sformatf(
                      "%s: %0d AW offered after the failed completion B at cycle %0d, %s",
                      where, late, failed.b_cycle, first));
    $display("%s: watched to cycle %0d", where, env.monitor.cycle);

    // the failed job's slot is still taken and the ring is not full
    env.regs.expect_reg(REG_FATAL, 2, "FATAL code at the end of the watch");
    env.regs.read_ok(REG_STATUS, data);
    hsl_tb_log::check(data[2:0] == 3'b011, $sformatf(
                      "%s: STATUS %h at the end of the watch, FATAL and BUSY alone expected",
                      where, data));
    env.regs.read_ok(REG_IRQ_STATUS, data);
    hsl_tb_log::check(data[1], {where, ": IRQ_STATUS.FATAL not held"});
    env.regs.expect_reg(REG_CQ_TAIL, cq_tail, "CQ_TAIL at the end of the watch");
    env.regs.read_ok(REG_SQ_HEAD, data);
    hsl_tb_log::check(data >= sq_head_low && data <= sq_head_high, $sformatf(
                      "%s: SQ_HEAD %0d at the end of the watch, %0d to %0d expected",
                      where, data, sq_head_low, sq_head_high));
    hsl_tb_log::equal(env.axil.irq, 1, {where, ": irq at the end of the watch"});
  endtask

  // READS AFTER AN ABORT
  function automatic bit in_range(longint address, longint lo, longint bytes);
    return address >= lo && address < lo + bytes;
  endfunction

  // No AR of the job's tile table, anchors or query is offered after the
  // ABORT's B, apart from the rest of an anchor load whose first burst was
  // offered by then. Image reads are left out, as a prefetch in flight
  // completes and other jobs may name the same image.
  function automatic void check_abort_reads(hsl_tb_env env, hsl_tb_job job, longint abort_b,
                                            string where);
    int late = 0;
    string first = "";
    foreach (env.monitor.read_events[n]) begin
      hsl_tb_read_event entry = env.monitor.read_events[n];
      string kind = "";
      if (entry.offer_cycle <= abort_b) continue;
      if (in_range(entry.address, job.tile_table_address, 32 * job.tiles.size()))
        kind = "tile table read";
      foreach (job.tiles[t]) begin
        longint anchor_bytes = hsl_bin_graph::pad32(16 * job.tiles[t].anchors.size());
        longint query_bytes = hsl_bin_graph::pad32((job.tiles[t].query.size() + 3) / 4);
        if (in_range(entry.address, job.anchor_address[t], anchor_bytes)) begin
          bit begun = 0;
          foreach (env.monitor.read_events[m])
          if (env.monitor.read_events[m].offer_cycle <= abort_b
              && in_range(env.monitor.read_events[m].address, job.anchor_address[t],
                          anchor_bytes))
            begun = 1;
          if (!begun) kind = $sformatf("anchor read of tile %0d", t);
        end
        if (in_range(entry.address, job.query_address[t], query_bytes))
          kind = $sformatf("query read of tile %0d", t);
      end
      if (kind == "") continue;
      $display("%s: %s of job %0d at %h, %0d beats, offered at cycle %0d", where, kind, job.tag,
               entry.address, entry.beats, entry.offer_cycle);
      if (late++ == 0) first = $sformatf(", the first a %s at cycle %0d", kind, entry.offer_cycle);
    end
    hsl_tb_log::check(late == 0, $sformatf(
                      "%s: %0d reads of aborted job %0d offered after the ABORT's B at cycle %0d%s",
                      where, late, job.tag, abort_b, first));
  endfunction

  // Counters that the interface defines exactly, against the testbench's counts,
  // and bounds on the others.
  task automatic check_all_counters(hsl_tb_env env, int tiles, int jobs, longint anchors,
                                    string name);
    longint value;
    longint cycles;
    longint mode_cycles;
    longint align_edit;
    bit [31:0] tail;
    // the host sees an entry before its B response, which the job counter waits for
    for (int n = 0; n < 1000; n++) begin
      env.regs.read_ok(REG_CQ_TAIL, tail);
      if (tail[11:0] == env.host.cq_head) break;
    end
    hsl_tb_log::equal(tail[11:0], env.host.cq_head, {name, ": CQ_TAIL before the counters"});
    check_counters(env, tiles, jobs, name);
    for (int n = 0; n < 3; n++) begin
      int index = (n == 0) ? 0 : 7 + n;
      read_counter(env, index, value);
      hsl_tb_log::equal(value, 0, $sformatf("%s: bytes counted for class %0d", name, index));
    end
    read_counter(env, 35, cycles);
    hsl_tb_log::check(cycles > 0 && cycles <= env.ctrl.cycle, $sformatf(
                      "%s: cycle counter %0d, %0d testbench cycles", name, cycles, env.ctrl.cycle));
    read_counter(env, PRF_ANCHORS, value);
    hsl_tb_log::equal(value, anchors, {name, ": anchors chained counter"});
    read_counter(env, PRF_LC_CYCLES, mode_cycles);
    read_counter(env, PRF_ALIGN_CYCLES, align_edit);
    read_counter(env, PRF_EDIT_CYCLES, value);
    align_edit += value;
    hsl_tb_log::check(mode_cycles + align_edit <= cycles, $sformatf(
                      "%s: %0d chaining and %0d alignment and edit cycles in %0d cycles",
                      name, mode_cycles, align_edit, cycles));
    hsl_tb_log::check(mode_cycles > 0 && align_edit > 0, $sformatf(
                      "%s: mode cycles %0d and %0d", name, mode_cycles, align_edit));
    for (int row = 0; row < 16; row++) begin
      read_counter(env, 16 + row, value);
      if (row >= env.rows) hsl_tb_log::equal(value, 0, $sformatf("%s: busy cycles of absent row %0d",
                                                                  name, row));
      else
        hsl_tb_log::check(value <= align_edit, $sformatf(
                          "%s: row %0d busy %0d cycles of %0d", name, row, value, align_edit));
    end
    read_counter(env, 33, value);
    hsl_tb_log::check(value > 0 && value <= HEAP_DEPTH, $sformatf(
                      "%s: heap maximum %0d", name, value));
    begin
      longint maximum = value;
      read_counter(env, 32, value);
      hsl_tb_log::check(value <= maximum * cycles, $sformatf(
                        "%s: heap occupancy sum %0d above maximum %0d times %0d cycles",
                        name, value, maximum, cycles));
      read_counter(env, 34, value);
      hsl_tb_log::check(value <= cycles && (maximum == HEAP_DEPTH || value == 0), $sformatf(
                        "%s: %0d heap-full cycles with maximum %0d", name, value, maximum));
    end
    for (int n = 40; n <= 45; n++) begin
      read_counter(env, n, value);
      hsl_tb_log::check(value <= cycles, $sformatf("%s: stall counter %0d is %0d in %0d cycles",
                                                   name, n, value, cycles));
    end
  endtask

  function automatic longint anchors_of(hsl_tb_job jobs[$]);
    longint total = 0;
    foreach (jobs[j]) foreach (jobs[j].tiles[t]) total += jobs[j].tiles[t].anchors.size();
    return total;
  endfunction

  // Line graph of equal vertices, used where a test needs exact tile sizes.
  function automatic hsl_bin_graph line_graph(hsl_tb_random random, int vertices, int length);
    hsl_bin_graph graph = new();
    for (int v = 0; v < vertices; v++) begin
      byte unsigned bases[$];
      for (int n = 0; n < length; n++) bases.push_back(random.base());
      void'(graph.add_vertex(bases));
      if (v > 0) graph.add_edge(v - 1, v);
    end
    return graph;
  endfunction

  // Read along the whole line with one anchor of the given span every step bases,
  // and extra query bases after the graph's end that stay soft-clipped.
  function automatic hsl_tile line_tile(hsl_tb_random random, hsl_bin_graph graph, int anchors,
                                        int span, longint query_bases, int read_id);
    hsl_tile tile = new();
    int placed = 0;
    tile.read_id = read_id;
    foreach (graph.vertices[v])
    foreach (graph.vertices[v].bases[n]) tile.query.push_back(graph.vertices[v].bases[n]);
    foreach (graph.vertices[v]) begin
      int length = graph.length(v);
      int per_vertex = (anchors - placed + graph.vertices.size() - v - 1) / (graph.vertices.size()
          - v);
      int step = (per_vertex > 1) ? (length - span) / (per_vertex - 1) : 1;
      for (int a = 0; a < per_vertex && placed < anchors; a++) begin
        tile.add_anchor(v, span + step * a, v * length + span + step * a, span);
        placed++;
      end
    end
    while (tile.query.size() < query_bases) tile.query.push_back(random.base());
    return tile;
  endfunction

  // ==========================================================================
  // RECORDS
  // ==========================================================================

  // Write errors on the pieces of records split at 4 KB, and read errors on a
  // tile descriptor, anchors and a query.
  class top_record_errors extends hsl_tb_test;
    function new();
      super.new("top_record_errors");
      watchdog_cycles = 1_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job job = random_job(env, 7, 350, 700);
      hsl_tb_job after;
      env.setup(2'b00);

      // records 0 to 3 straddle a 4 KB boundary one body word after the header
      for (int t = 0; t < 4; t++) job.record_split[t] = 96;
      job.place(env.mem, env.alloc, env.monitor);
      // 0: body word before the boundary, 1: body word after it, 2: header, 3: clean
      env.slave.add_error(job.record_address[0] + 64, job.record_address[0] + 96, 2'b10, 0, 1);
      job.record_error[0] = 8'h12;
      env.slave.add_error(job.record_address[1] + 96, job.record_address[1] + 128, 2'b11, 0, 1);
      job.record_error[1] = 8'h13;
      env.slave.add_error(job.record_address[2], job.record_address[2] + 32, 2'b10, 0, 1);
      job.record_error[2] = 8'h12;
      job.header_error[2] = 1;
      // 4: tile descriptor, 5: anchors, 6: query
      env.slave.add_error(job.tile_table_address + 32 * 4, job.tile_table_address + 32 * 5, 2'b10,
                          1, 0);
      job.tile_desc_error[4] = 8'h10;
      env.slave.add_error(job.anchor_address[5], job.anchor_address[5] + 32, 2'b11, 1, 0);
      job.load_error[5] = 8'h11;
      job.load_error_class[5] = 3;
      env.slave.add_error(job.query_address[6], job.query_address[6] + 32, 2'b10, 1, 0);
      job.load_error[6] = 8'h10;
      job.load_error_class[6] = 4;
      foreach (job.tiles[t])
      $display("%s: tile %0d record at %h, %0d B by the model", name, t, job.record_address[t],
               env.scoreboard.expect_tile(job, t).rec == null ? 0 :
                   env.scoreboard.expect_tile(job, t).rec.bytes());
      env.submit('{job});
      env.collect('{job}, name, 1_200_000);

      // a clean job on the same image afterwards
      after = same_image_job(env, job, 2, 300, 600);
      env.submit('{after});
      env.collect('{after}, name, 400_000);
    endtask
  endclass

  // Records cut at the result capacity, then capacities below the header, each
  // in a job of its own after the others.
  class top_truncated extends hsl_tb_test;
    function new();
      super.new("top_truncated");
      watchdog_cycles = 1_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job job = random_job(env, 3, 300, 600);
      int model_units[$];
      env.setup(2'b00);
      roomy_split(env, job);
      foreach (job.tiles[t]) begin
        hsl_model  model = new(job.params, job.graph);
        hsl_record rec = model.map_tile(job.tiles[t]);
        model_units.push_back(int'(rec.bytes() / 32));
      end
      // one unit short, half, exactly the header
      job.record_capacity.push_back(model_units[0] - 1);
      job.record_capacity.push_back((model_units[1] + 2) / 2 > 2 ? (model_units[1] + 2) / 2 : 3);
      job.record_capacity.push_back(2);
      foreach (job.tiles[t])
      $display("%s: tile %0d model record %0d units, capacity %0d", name, t, model_units[t],
               job.record_capacity[t]);
      env.submit('{job});
      env.collect('{job}, name, 800_000);

      // one unit, then none
      for (int capacity = 1; capacity >= 0; capacity--) begin
        hsl_tb_job below = same_image_job(env, job, 0, 0, 0);
        below.add_tile(job.tiles[0]);
        below.tiles[0].tile_index = 0;
        below.record_capacity.push_back(capacity);
        below.place(env.mem, env.alloc, env.monitor, 1);
        env.submit('{below});
        env.collect('{below}, $sformatf("%s (capacity %0d)", name, capacity), 600_000);
      end
    endtask
  endclass

  // Tiles refused for a result capacity below the header between running tiles of
  // one job, and a second job on the same image, submitted with it, whose first and
  // last tiles are refused. Every running tile has a read of its own that crosses a
  // bubble, so a query or anchors loaded for the wrong tile show in its record.
  class top_refused_between extends hsl_tb_test;
    localparam int RUN = -1;  // a running tile, with room for the model's record
    localparam int TRIES = 60;
    localparam int MIN_READ = 400;
    localparam int MAX_READ = 900;
    localparam int EDIT_PAIRS = 3;  // pairs of several paths per running tile
    localparam int BIN_DRAWS = 10;

    hsl_tile drawn[$];
    longint taken_cycles[4][$];  // monitor cycles of the LC, GC, EDIT and ALIGN commands
    bit watching;

    function new();
      super.new("top_refused_between");
      watchdog_cycles = 4_000_000;
    endfunction

    static function int edit_pairs(hsl_record rec);
      int count = 0;
      foreach (rec.pairs[p]) if (rec.pairs[p].paths.size() > 1) count++;
      return count;
    endfunction

    function bit new_query(hsl_tile tile);
      foreach (drawn[n]) if (drawn[n].query == tile.query) return 0;
      return 1;
    endfunction

    // A read that the model maps to a path and CIGAR after edit distance on at least
    // three pairs of several paths. Returns null when no draw gives one.
    function hsl_tile running_read(hsl_tb_env env, hsl_tb_job job, hsl_tb_read_gen read_gen,
                                   int read_id);
      job.params.max_gap = job.max_gap;
      job.params.ir_banks = job.ir_banks;
      for (int attempt = 0; attempt < TRIES; attempt++) begin
        hsl_tb_read read = read_gen.sample(
            job.graph, env.random.range(MIN_READ, MAX_READ), read_id
        );
        hsl_model model = new(job.params, job.graph);
        hsl_record rec;
        if (read.tile.query.size() < MIN_READ || !new_query(read.tile)) continue;
        rec = model.map_tile(read.tile);
        if (rec.ir_overflow || rec.flags[FLAG_UNMAPPED] || rec.cigar.size() == 0) continue;
        if (edit_pairs(rec) >= EDIT_PAIRS) return read.tile;
      end
      return null;
    endfunction

    // Tiles in the order of the pattern, a capacity of 0 or 1 unit for each refused tile.
    function bit fill(hsl_tb_env env, hsl_tb_job job, int pattern[$]);
      hsl_tb_read_gen read_gen = new(env.random);
      foreach (pattern[t]) begin
        int read_id = 32'h1000 * job.tag + t;
        hsl_tile tile = null;
        if (pattern[t] == RUN) tile = running_read(env, job, read_gen, read_id);
        else begin
          for (int attempt = 0; attempt < TRIES && tile == null; attempt++) begin
            hsl_tb_read read = read_gen.sample(
                job.graph, env.random.range(MIN_READ, MAX_READ), read_id
            );
            if (new_query(read.tile)) tile = read.tile;
          end
        end
        if (tile == null) return 0;
        drawn.push_back(tile);
        job.add_tile(tile);
        job.record_capacity.push_back(pattern[t] == RUN ? job.default_capacity(tile) : pattern[t]);
      end
      return 1;
    endfunction

    task watch_commands(hsl_tb_env env);
      longint seen[4];
      foreach (seen[op]) seen[op] = hsl_tb_phase_pkg::taken[op];
      while (watching) begin
        @(posedge env.ctrl.clk);
        foreach (seen[op])
        if (hsl_tb_phase_pkg::taken[op] != seen[op]) begin
          taken_cycles[op].push_back(env.monitor.cycle);
          seen[op] = hsl_tb_phase_pkg::taken[op];
        end
      end
    endtask

    function longint first_read(hsl_tb_env env, longint address, longint bytes);
      longint first = -1;
      foreach (env.monitor.read_events[n])
      if (in_range(env.monitor.read_events[n].address, address, bytes)
          && (first < 0 || env.monitor.read_events[n].offer_cycle < first))
        first = env.monitor.read_events[n].offer_cycle;
      return first;
    endfunction

    function longint header_aw(hsl_tb_env env, hsl_tb_job job, int t);
      longint first = -1;
      foreach (env.monitor.write_events[n])
      if (in_range(env.monitor.write_events[n].address, job.record_address[t], 64)
          && (first < 0 || env.monitor.write_events[n].aw_cycle < first))
        first = env.monitor.write_events[n].aw_cycle;
      return first;
    endfunction

    // Running tiles behind one or more refused tiles that take the parity of the running
    // tile before them: waits holds a flag per tile of both patterns in submission order,
    // and the count is returned. Every tile of both jobs takes the next parity in turn.
    static function int waiting_tiles(int first[$], int second[$], ref bit waits[$]);
      int pattern[$] = first;
      int count = 0;
      int last_parity = -1;
      bit refused = 0;
      foreach (second[t]) pattern.push_back(second[t]);
      waits.delete();
      foreach (pattern[t]) begin
        waits.push_back(0);
        if (pattern[t] != RUN) refused = 1;
        else begin
          if (refused && t % 2 == last_parity) begin
            waits[t] = 1;
            count++;
          end
          last_parity = t % 2;
          refused = 0;
        end
      end
      return count;
    endfunction

    // first AR offer of a tile's anchors and of its query, -1 for none
    function void first_tile_reads(hsl_tb_env env, hsl_tb_job job, int t, output longint anchors,
                                   output longint query);
      anchors = first_read(env, job.anchor_address[t],
                           hsl_bin_graph::pad32(16 * job.tiles[t].anchors.size()));
      query = first_read(env, job.query_address[t],
                         hsl_bin_graph::pad32((job.tiles[t].query.size() + 3) / 4));
    endfunction

    function longint first_load(hsl_tb_env env, hsl_tb_job job, int t);
      longint anchors;
      longint query;
      first_tile_reads(env, job, t, anchors, query);
      if (anchors < 0 || (query >= 0 && query < anchors)) return query;
      return anchors;
    endfunction

    // A refused tile is turned away before its loads, so no AR may name its anchors or query.
    function void check_unloaded(hsl_tb_env env, hsl_tb_job job, int t);
      longint anchors;
      longint query;
      first_tile_reads(env, job, t, anchors, query);
      hsl_tb_log::check(anchors < 0 && query < 0, $sformatf(
                        "%s job %0d tile %0d: refused, yet anchors offered at %0d, query at %0d",
                        name, job.tag, t, anchors, query));
    endfunction

    task body(hsl_tb_env env);
      int between[$] = '{RUN, 0, RUN, 1, 0, RUN, 1, RUN};
      int ends[$] = '{1, RUN, 0, RUN, 0};
      hsl_tb_job jobs[$];
      int running = 0;
      int run_index = 0;
      int draws = 0;
      bit waiting[$];
      int waits = waiting_tiles(between, ends, waiting);
      int checked = 0;
      int tile_index = 0;  // across both jobs, in submission order
      int last_job = -1;
      int last_tile = -1;
      bit commands_match = 1;
      longint align_before;
      longint edit_before;
      longint align_after;
      longint edit_after;
      longint start;
      env.setup(2'b00);
      env.monitor.log_reads = 1;

      // bins until every tile of both patterns finds its read
      while (jobs.size() == 0) begin
        hsl_tb_bin_knobs knobs = new();
        hsl_tb_job_knobs job_knobs = new();
        hsl_job_params params = env.default_params();
        hsl_tb_job first;
        hsl_tb_job second;
        if (draws == BIN_DRAWS)
          $fatal(1, "%s: none of %0d bins gives a read to every tile", name, BIN_DRAWS);
        if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
        if (!job_knobs.randomize()) hsl_tb_log::fail("job knobs do not solve");
        job_knobs.apply(params);
        first = env.new_job(params, long_bin(env, knobs, MAX_READ));
        roomy_split(env, first);
        drawn.delete();
        draws++;
        if (!fill(env, first, between)) continue;
        first.place(env.mem, env.alloc, env.monitor);
        second = same_image_job(env, first, 0, 0, 0);
        if (!fill(env, second, ends)) continue;
        second.place(env.mem, env.alloc, env.monitor, 1);
        jobs = '{first, second};
      end
      $display("%s: %0d bins drawn, %0d vertices, %0d listed bubbles", name, draws,
               jobs[0].graph.vertices.size(), jobs[0].graph.bubbles.size());
      foreach (jobs[j])
      foreach (jobs[j].tiles[t]) begin
        hsl_model  model = new(jobs[j].params, jobs[j].graph);
        hsl_record rec = model.map_tile(jobs[j].tiles[t]);
        $display("%s: job %0d tile %0d, %0d bases, %0d anchors, %0d edit-distance pairs",
                 name, jobs[j].tag, t, jobs[j].tiles[t].query.size(),
                 jobs[j].tiles[t].anchors.size(), edit_pairs(rec));
        $display("%s: job %0d tile %0d model record %0d units, capacity %0d", name, jobs[j].tag,
                 t, int'(rec.bytes() / 32), jobs[j].record_capacity[t]);
      end

      // both jobs in one doorbell, with the execute commands watched
      read_counter(env, PRF_ALIGN_CYCLES, align_before);
      read_counter(env, PRF_EDIT_CYCLES, edit_before);
      start = env.ctrl.cycle;
      watching = 1;
      fork
        begin
          env.submit(jobs);
          env.collect(jobs, name, 3_000_000);
          watching = 0;
        end
        watch_commands(env);
      join
      read_counter(env, PRF_ALIGN_CYCLES, align_after);
      read_counter(env, PRF_EDIT_CYCLES, edit_after);
      $display("%s: %0d cycles, %0d in alignment mode, %0d in edit-distance mode", name,
               env.ctrl.cycle - start, align_after - align_before, edit_after - edit_before);

      foreach (jobs[j])
      foreach (jobs[j].tiles[t])
      if (jobs[j].record_capacity[t] < 2) check_unloaded(env, jobs[j], t);

      // commands, one of each kind per running tile, matched to the tiles in order
      foreach (jobs[j]) foreach (jobs[j].tiles[t]) if (jobs[j].record_capacity[t] >= 2) running++;
      foreach (taken_cycles[op]) if (taken_cycles[op].size() != running) commands_match = 0;
      hsl_tb_log::check(commands_match, $sformatf(
                        "%s: %0d running tiles took %0d LC, %0d GC, %0d EDIT and %0d ALIGN commands",
                        name, running, taken_cycles[0].size(), taken_cycles[1].size(),
                        taken_cycles[2].size(), taken_cycles[3].size()));

      // Phase figures, and the wait of each tile that takes the halves of the running tile
      // before it. Neither answer to ALIGN is visible at the ports or to the phase probe, so
      // the bound is the filter taking that tile's ALIGN command. The filter answers only
      // after it, and the sequence half is given back only after the answer.
      if (commands_match)
      foreach (jobs[j])
      foreach (jobs[j].tiles[t]) begin
        if (jobs[j].record_capacity[t] >= 2) begin
          longint load = first_load(env, jobs[j], t);
          longint header = header_aw(env, jobs[j], t);
          longint lc = taken_cycles[0][run_index];
          longint gc = taken_cycles[1][run_index];
          longint edit = taken_cycles[2][run_index];
          longint align = taken_cycles[3][run_index];
          $display("%s: job %0d tile %0d, first load %0d, LC %0d, EDIT %0d, GC %0d, ALIGN %0d",
                   name, jobs[j].tag, t, load, lc, edit, gc, align);
          $display("%s: job %0d tile %0d, header %0d, EDIT to GC %0d, GC to ALIGN %0d, to header %0d",
                   name, jobs[j].tag, t, header, gc - edit, align - gc, header - align);
          if (waiting[tile_index]) begin
            longint previous_align = taken_cycles[3][run_index - 1];
            hsl_tb_log::check(load > previous_align, $sformatf(
                              "%s job %0d tile %0d: first load at %0d, not after the ALIGN of job %0d tile %0d at %0d",
                              name, jobs[j].tag, t, load, last_job, last_tile, previous_align));
            checked++;
          end
          last_job = jobs[j].tag;
          last_tile = t;
          run_index++;
        end
        tile_index++;
      end
      hsl_tb_log::equal(checked, waits, $sformatf("%s: tiles checked to wait for the halves", name));
    endtask
  endclass

  // ==========================================================================
  // CAPACITY
  // ==========================================================================

  // Tiles at the capacity bound and one unit past it, for each inequality.
  class top_capacity extends hsl_tb_test;
    function new();
      super.new("top_capacity");
      watchdog_cycles = 3_000_000;
    endfunction

    // IR term of the bound for T anchors and the sum rc + 2 rp.
    static function longint ir_bytes(longint anchors, int rc, int rp);
      return 8 * anchors + (((32 * rc + 64 * rp) * anchors + 255) >> 8);
    endfunction

    // Smallest anchor count and rho codes whose IR term equals the target.
    static function bit find_ir(longint target, output int anchors, output int rc,
                                output int rp);
      for (int t = 1; t <= 4096; t++)
      for (int p = 0; p < 256; p++)
      for (int c = 0; c < 256; c += 255)
      if (ir_bytes(t, c, p) == target) begin
        anchors = t;
        rc = c;
        rp = p;
        return 1;
      end
      return 0;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      longint bank = env.scoreboard.bank_bytes;
      int anchors;
      int rc;
      int rp;
      hsl_bin_graph graph = line_graph(env.random, 4, 1000);
      env.setup(2'b00);

      // anchor half: A = 1, so 16 T = B meets and one more anchor breaks
      begin
        hsl_tb_job job = env.new_job(env.default_params(), graph);
        set_split(job, 1, 7, 1, 7);
        job.add_tile(line_tile(env.random, graph, int'(bank / 16), 4, 4000, 32'hCA00));
        job.add_tile(line_tile(env.random, graph, int'(bank / 16) + 1, 4, 4000, 32'hCA01));
        jobs.push_back(job);
      end

      // sequence half: S = 1, so 4 B bases meet and one more base breaks
      begin
        hsl_tb_job job = env.new_job(env.default_params(), graph);
        set_split(job, 2, 2, 1, 11);
        job.add_tile(line_tile(env.random, graph, 40, 17, 4 * bank, 32'hCB00));
        job.add_tile(line_tile(env.random, graph, 40, 17, 4 * bank + 1, 32'hCB01));
        jobs.push_back(job);
      end

      // IR half: I = 1, rho codes chosen so that the term meets B and passes it by one byte
      begin
        hsl_tb_job job;
        hsl_tb_job past;
        int anchors_past;
        int rc_past;
        int rp_past;
        bit found = find_ir(bank, anchors, rc, rp);
        bit found_past = find_ir(bank + 1, anchors_past, rc_past, rp_past);
        hsl_tb_log::check(found && found_past, $sformatf(
                          "%s: no anchor count meets the IR term of %0d B", name, bank));
        job = env.new_job(env.default_params(), graph);
        set_split(job, 2, 1, 2, 11);
        job.params.rho_c = rc;
        job.params.rho_p = rp;
        job.add_tile(line_tile(env.random, graph, anchors, 4, 4000, 32'hCC00));
        $display("%s: IR term %0d B with %0d anchors, rc %0d, rp %0d", name, ir_bytes(
                 anchors, rc, rp), anchors, rc, rp);
        jobs.push_back(job);
        past = env.new_job(env.default_params(), graph);
        set_split(past, 2, 1, 2, 11);
        past.params.rho_c = rc_past;
        past.params.rho_p = rp_past;
        past.add_tile(line_tile(env.random, graph, anchors_past, 4, 4000, 32'hCC01));
        $display("%s: IR term %0d B with %0d anchors, rc %0d, rp %0d", name, ir_bytes(
                 anchors_past, rc_past, rp_past), anchors_past, rc_past, rp_past);
        jobs.push_back(past);
      end

      // topology half: Tp = 1 and an image padded to exactly B; one word more fails the descriptor
      begin
        hsl_tb_job job = env.new_job(env.default_params(), graph);
        hsl_tb_job over = env.new_job(env.default_params(), graph);
        set_split(job, 5, 5, 5, 1);
        job.image_bytes_override = bank;
        job.add_tile(line_tile(env.random, graph, 40, 17, 4000, 32'hCD00));
        jobs.push_back(job);
        set_split(over, 5, 5, 5, 1);
        over.image_bytes_override = bank + 32;
        over.add_tile(line_tile(env.random, graph, 40, 17, 4000, 32'hCD01));
        over.expect_job(JOB_BAD_DESC, 8'h05, CLASS_CHECK);
        jobs.push_back(over);
      end

      foreach (jobs[n]) begin
        foreach (jobs[n].tiles[t])
        $display("%s: job %0d tile %0d, %0d anchors, %0d bases", name, n, t, jobs[n].tiles[t]
                 .anchors.size(), jobs[n].tiles[t].query.size());
        env.submit('{jobs[n]});
        env.collect('{jobs[n]}, name, 2_000_000);
      end
    endtask
  endclass

  // The completion names the error of the lowest failed tile, whatever the
  // order in which the tiles fail. A capacity below the header is checked first.
  class top_first_error extends hsl_tb_test;
    function new();
      super.new("top_first_error");
      watchdog_cycles = 600_000;
    endfunction

    task body(hsl_tb_env env);
      longint bank = env.scoreboard.bank_bytes;
      hsl_bin_graph graph = line_graph(env.random, 4, 1000);
      hsl_tb_job job = env.new_job(env.default_params(), graph);
      env.setup(2'b00);
      set_split(job, 1, 7, 1, 7);
      // OK, past the anchor bound, past it with a capacity of one unit, OK
      job.add_tile(line_tile(env.random, graph, 40, 17, 4000, 32'hCE00));
      job.add_tile(line_tile(env.random, graph, int'(bank / 16) + 1, 4, 4000, 32'hCE01));
      job.add_tile(line_tile(env.random, graph, int'(bank / 16) + 1, 4, 4000, 32'hCE02));
      job.add_tile(line_tile(env.random, graph, 40, 17, 4000, 32'hCE03));
      for (int t = 0; t < 4; t++) job.record_capacity.push_back(t == 2 ? 1 : 16);
      env.submit('{job});
      env.collect('{job}, name, 500_000);
    endtask
  endclass

  // Tiles that fail BAD_TILE on each of its fields, and one that would fail it
  // with a capacity below the header, between tiles that run.
  class top_tile_checks extends hsl_tb_test;
    function new();
      super.new("top_tile_checks");
      watchdog_cycles = 600_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_bin_graph graph = line_graph(env.random, 4, 1000);
      hsl_tb_job job = env.new_job(env.default_params(), graph);
      hsl_tile tile;
      env.setup(2'b00);

      // OK, no anchors, past the anchor limit, no query, no anchors with one unit, OK
      job.add_tile(line_tile(env.random, graph, 40, 17, 4000, 32'hCF00));
      tile = line_tile(env.random, graph, 40, 17, 4000, 32'hCF01);
      tile.anchors.delete();
      job.add_tile(tile);
      job.add_tile(line_tile(env.random, graph, 4097, 4, 4000, 32'hCF02));
      tile = line_tile(env.random, graph, 40, 17, 4000, 32'hCF03);
      tile.query.delete();
      job.add_tile(tile);
      tile = line_tile(env.random, graph, 40, 17, 4000, 32'hCF04);
      tile.anchors.delete();
      job.add_tile(tile);
      job.add_tile(line_tile(env.random, graph, 40, 17, 4000, 32'hCF05));
      for (int t = 0; t < 6; t++) job.record_capacity.push_back(t == 4 ? 1 : 16);
      env.submit('{job});
      env.collect('{job}, name, 500_000);
    endtask
  endclass

  // Tiles whose anchors break the order of vertex, r_end and q_end at the first pair, in
  // the middle and at the last pair, on each key, between tiles that run. A tile with two
  // equal anchors is in order and runs.
  class top_bad_anchors extends hsl_tb_test;
    function new();
      super.new("top_bad_anchors");
      watchdog_cycles = 800_000;
    endfunction

    function hsl_tile swapped(hsl_tb_env env, hsl_bin_graph graph, int read_id, int first,
                              int second);
      hsl_tile tile = line_tile(env.random, graph, 40, 17, 4000, read_id);
      hsl_anchor keep = tile.anchors[first];
      tile.anchors[first] = tile.anchors[second];
      tile.anchors[second] = keep;
      return tile;
    endfunction

    task body(hsl_tb_env env);
      hsl_bin_graph graph = line_graph(env.random, 4, 1000);
      hsl_tb_job job = env.new_job(env.default_params(), graph);
      hsl_tile tile;
      env.setup(2'b00);

      // OK, then r_end falling at the first pair
      job.add_tile(line_tile(env.random, graph, 40, 17, 4000, 32'hBA00));
      job.add_tile(swapped(env, graph, 32'hBA01, 0, 1));

      // vertex falling in the middle, with r_end rising across it
      tile = line_tile(env.random, graph, 40, 17, 4000, 32'hBA02);
      tile.anchors[20].r_end = tile.anchors[19].r_end + 1;
      tile.anchors[20].vertex = tile.anchors[19].vertex - 1;
      job.add_tile(tile);

      // equal vertex and r_end with q_end falling
      tile = line_tile(env.random, graph, 40, 17, 4000, 32'hBA03);
      tile.anchors[6].r_end = tile.anchors[5].r_end;
      tile.anchors[6].q_end = tile.anchors[5].q_end - 1;
      job.add_tile(tile);

      // two equal anchors, in order
      tile = line_tile(env.random, graph, 40, 17, 4000, 32'hBA04);
      tile.anchors.insert(12, tile.anchors[12]);
      job.add_tile(tile);

      // r_end falling at the last pair, then a tile that runs
      job.add_tile(swapped(env, graph, 32'hBA05, 38, 39));
      job.add_tile(line_tile(env.random, graph, 40, 17, 4000, 32'hBA06));

      foreach (job.tiles[t]) job.record_capacity.push_back(16);
      hsl_tb_log::check(hsl_model::anchors_in_order(job.tiles[0]) &&
                        !hsl_model::anchors_in_order(job.tiles[1]) &&
                        !hsl_model::anchors_in_order(job.tiles[2]) &&
                        !hsl_model::anchors_in_order(job.tiles[3]) &&
                        hsl_model::anchors_in_order(job.tiles[4]) &&
                        !hsl_model::anchors_in_order(job.tiles[5]) &&
                        hsl_model::anchors_in_order(job.tiles[6]),
                        {name, ": anchor order of the tiles as built"});
      env.submit('{job});
      env.collect('{job}, name, 600_000);
    endtask
  endclass

  // ==========================================================================
  // TOPOLOGY REUSE
  // ==========================================================================

  // Jobs with different splits back to back, on the same image and on another.
  class top_split_change extends hsl_tb_test;
    function new();
      super.new("top_split_change");
      watchdog_cycles = 2_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job first = random_job(env, 3, 200, 500);
      hsl_tb_job second;
      hsl_tb_job third;
      hsl_tb_job fourth;
      hsl_tb_job other = random_job(env, 2, 200, 500);
      longint expected_topology;
      env.setup(2'b00);
      roomy_split(env, first);
      first.place(env.mem, env.alloc, env.monitor);

      // the same image under another split must be loaded again
      second = reads_job(env, first.params, first.graph, 3, 200, 500);
      set_split(second, 2, 6, 3, 5);
      if (env.rows < 16) set_split(second, 2, 7, 3, 4);
      second.bin_address = first.bin_address;
      second.bin_size = first.bin_size;
      second.place(env.mem, env.alloc, env.monitor, 1);

      // same image and split as the second: reused
      third = same_image_job(env, second, 2, 200, 500);

      // another image under a third split
      set_split(other, 3, 5, 2, 6);
      fourth = same_image_job(env, first, 2, 200, 500);
      set_split(fourth, 4, 4, 1, 7);
      if (env.rows < 16) begin
        set_split(other, 3, 8, 1, 4);
        set_split(fourth, 2, 9, 1, 4);
      end

      env.submit('{first, second, third, other, fourth});
      env.collect('{first, second, third, other, fourth}, name, 1_800_000);
      expected_topology = 3 * first.bin_size + other.bin_size;
      hsl_tb_log::equal(env.monitor.read_bytes[5], expected_topology, {
                        name, ": topology bytes, one load per split change"});
    endtask
  endclass

  // An image rewritten in place with a new generation is loaded again.
  class top_same_address extends hsl_tb_test;
    function new();
      super.new("top_same_address");
      watchdog_cycles = 1_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job first = random_job(env, 2, 200, 500);
      hsl_tb_job second;
      hsl_tb_job third;
      hsl_bin_graph rewritten = new();
      env.setup(2'b00);
      roomy_split(env, first);
      first.generation = 7;
      env.submit('{first});
      env.collect('{first}, name, 600_000);

      // same shape and size, other bases
      foreach (first.graph.vertices[v]) begin
        byte unsigned bases[$];
        foreach (first.graph.vertices[v].bases[n]) bases.push_back(env.random.base());
        void'(rewritten.add_vertex(bases));
        rewritten.vertices[v].edges = first.graph.vertices[v].edges;
      end
      rewritten.bubbles = first.graph.bubbles;
      second = reads_job(env, first.params, rewritten, 2, 200, 500);
      roomy_split(env, second);
      second.rewrite_image(env.mem, first.bin_address);
      hsl_tb_log::equal(second.bin_size, first.bin_size, {name, ": rewritten image size"});
      second.generation = 8;
      second.place(env.mem, env.alloc, env.monitor, 1);

      // the rewritten image again: reused
      third = same_image_job(env, second, 2, 200, 500);
      env.submit('{second, third});
      env.collect('{second, third}, name, 800_000);
      hsl_tb_log::equal(env.monitor.read_bytes[5], 2 * first.bin_size, {
                        name, ": topology bytes, loaded again after the rewrite"});
    endtask
  endclass

  // Two bins with the same vertex IDs and different edges, back to back.
  class top_bins_same_ids extends hsl_tb_test;
    function new();
      super.new("top_bins_same_ids");
      watchdog_cycles = 600_000;
    endfunction

    // Four vertices: 0 and 3 anchored, the allele 1 or 2 between them.
    function hsl_tb_job diamond_job(hsl_tb_env env, hsl_bin_graph graph, int allele);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_job job = env.new_job(env.default_params(), graph);
      bit none[int];
      bit anchored[int];
      anchored[0] = 1;
      anchored[3] = 1;
      job.add_tile(cases.read_along(graph, '{0, allele, 3}, none, 10, 20, anchored));
      job.tiles[0].read_id = 32'hD1A0 + allele;
      return job;
    endfunction

    task body(hsl_tb_env env);
      hsl_bin_graph first = new();
      hsl_bin_graph second = new();
      hsl_tb_job jobs[$];
      int lengths[4] = '{80, 30, 30, 80};
      foreach (lengths[v]) begin
        byte unsigned bases[$];
        for (int n = 0; n < lengths[v]; n++) bases.push_back(env.random.base());
        void'(first.add_vertex(bases));
        void'(second.add_vertex(bases));
      end
      // alleles of equal length, so only the edges tell the bins apart
      first.add_edge(0, 1);
      first.add_edge(1, 3);
      first.add_edge(2, 3);
      second.add_edge(0, 2);
      second.add_edge(1, 3);
      second.add_edge(2, 3);
      for (int n = 0; n < 3; n++) begin
        jobs.push_back(diamond_job(env, first, 1));
        jobs.push_back(diamond_job(env, second, 2));
      end
      env.setup(2'b00);
      env.submit(jobs);
      env.collect(jobs, name, 500_000);
      foreach (jobs[n])
      check_haplotype(env, jobs[n], (n % 2) ? '{0, 2, 3} : '{0, 1, 3}, $sformatf("%s job %0d", name,
                                                                               n));
    endtask
  endclass

  // Three jobs with different penalties and bins in flight at once.
  class top_three_jobs extends hsl_tb_test;
    function new();
      super.new("top_three_jobs");
      watchdog_cycles = 1_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      for (int round = 0; round < 2; round++) begin
        jobs.delete();
        for (int n = 0; n < 3; n++) jobs.push_back(random_job(env, 3, 100, 300));
        jobs[1].params.o1 = jobs[0].params.o1 + 3;
        jobs[1].params.x = jobs[0].params.x + 2;
        jobs[2].params.e1 = jobs[0].params.e1 + 1;
        jobs[2].params.gamma = jobs[0].params.gamma * 2;
        if (round == 0) env.setup(2'b00);
        env.submit(jobs);
        env.collect(jobs, name, 800_000);
      end
    endtask
  endclass

  // ==========================================================================
  // PREFETCH
  // ==========================================================================

  // An error on the next bin's prefetch while the current tile computes, and
  // an abort during a prefetch followed by a job naming the same image.
  class top_prefetch extends hsl_tb_test;
    function new();
      super.new("top_prefetch");
      watchdog_cycles = 2_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_bin_knobs knobs = new();
      hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
      hsl_tb_job current = random_job(env, 3, 400, 600);
      hsl_tb_job failing;
      hsl_tb_job next;
      hsl_tb_job again;
      hsl_tb_job long_job;
      hsl_tb_job aborted;
      hsl_tb_job same;
      bit seen;
      env.setup(2'b00);

      // error on the last beat of the next bin's image
      if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
      knobs.bubbles = 40;
      failing = reads_job(env, current.params, graph_gen.build(knobs), 2, 200, 400);
      current.place(env.mem, env.alloc, env.monitor);
      failing.place(env.mem, env.alloc, env.monitor);
      env.slave.add_error(failing.bin_address + failing.bin_size - 32,
                          failing.bin_address + failing.bin_size, 2'b10, 1, 0);
      failing.expect_job(JOB_BUS_ERROR, 8'h10, CLASS_TOPOLOGY);
      next = random_job(env, 2, 200, 400);
      env.submit('{current, failing, next});
      env.collect('{current, failing, next}, name, 1_500_000);

      // the failed image again once the memory answers: loaded afresh
      env.slave.error_ranges.delete();
      again = same_image_job(env, failing, 2, 200, 400);
      env.submit('{again});
      env.collect('{again}, name, 400_000);

      // abort during a large prefetch, then a job naming the same image
      long_job = random_job(env, 3, 400, 600);
      if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
      knobs.bubbles = 40;
      aborted = reads_job(env, current.params, graph_gen.build(knobs), 2, 200, 400);
      long_job.place(env.mem, env.alloc, env.monitor);
      aborted.place(env.mem, env.alloc, env.monitor);
      same = same_image_job(env, aborted, 2, 200, 400);
      env.slave.min_latency = 20;
      env.slave.max_latency = 60;
      env.submit('{long_job, aborted});
      begin
        longint start = env.ctrl.cycle;
        seen = 0;
        while (!seen && env.ctrl.cycle - start < 400_000) begin
          @(posedge env.ctrl.clk);
          seen = env.axi.arvalid === 1'b1 && env.axi.arready === 1'b1
              && env.axi.araddr >= aborted.bin_address
              && env.axi.araddr < aborted.bin_address + aborted.bin_size;
        end
      end
      hsl_tb_log::check(seen, {name, ": no prefetch of the second image seen"});
      abort(env, aborted.sq_index);
      aborted.expect_job(JOB_ABORTED, ERR_ABORTED, CLASS_NONE, 1);
      env.submit('{same});
      env.collect('{long_job, aborted, same}, name, 1_500_000);
    endtask
  endclass

  // ==========================================================================
  // ABORT
  // ==========================================================================

  // Abort in every state of a job, each followed by a job on the same image.
  class top_abort extends hsl_tb_test;
    function new();
      super.new("top_abort");
      watchdog_cycles = 6_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job image = random_job(env, 1, 300, 500);
      bit [31:0] data;
      bit seen;
      env.setup(2'b00, 6, 6);
      env.submit('{image});
      env.collect('{image}, name, 400_000);

      // held in the ring: the index is pending until the entry is fetched
      begin
        hsl_tb_job held = same_image_job(env, image, 2, 100, 200);
        hsl_tb_job after = same_image_job(env, image, 1, 100, 200);
        abort(env, env.host.sq_tail);
        env.regs.expect_reg(REG_ABORT_STATUS, 32'h8000_0000 | env.host.sq_tail,
                            "ABORT_STATUS with an unfetched entry aborted");
        held.expect_job(JOB_ABORTED, ERR_ABORTED, CLASS_NONE, 1);
        env.submit('{held, after});
        env.collect('{held, after}, {name, " (in the ring)"}, 600_000);
        env.regs.expect_reg(REG_ABORT_STATUS, 0, "ABORT_STATUS once the aborted entry is fetched");
      end

      // fetched but waiting behind a running job
      begin
        hsl_tb_job running = same_image_job(env, image, 3, 200, 400);
        hsl_tb_job waiting = same_image_job(env, image, 2, 100, 200);
        hsl_tb_job after = same_image_job(env, image, 1, 100, 200);
        env.submit('{running, waiting, after});
        wait_phase(env, running, PHASE_LOAD, 200_000, seen);
        abort(env, waiting.sq_index);
        waiting.expect_job(JOB_ABORTED, ERR_ABORTED, CLASS_NONE, 1);
        env.collect('{running, waiting, after}, {name, " (fetched)"}, 1_000_000);
      end

      // a descriptor that fails its checks, aborted before its turn: class NONE
      begin
        hsl_tb_job running = same_image_job(env, image, 3, 200, 400);
        hsl_tb_job bad = same_image_job(env, image, 1, 100, 200);
        hsl_tb_job after = same_image_job(env, image, 1, 100, 200);
        bad.params.k = 9;
        env.submit('{running, bad, after});
        wait_phase(env, running, PHASE_LOAD, 200_000, seen);
        abort(env, bad.sq_index);
        bad.expect_job(JOB_ABORTED, ERR_ABORTED, CLASS_NONE, 1);
        env.collect('{running, bad, after}, {name, " (bad descriptor)"}, 1_000_000);
      end

      // running, in each phase of its first tile
      for (int phase = PHASE_LOAD; phase <= PHASE_WRITEBACK; phase++) begin
        hsl_tb_job running = same_image_job(env, image, 3, 200, 400);
        hsl_tb_job after = same_image_job(env, image, 2, 100, 200);
        string where = $sformatf("%s (%s)", name, phase_name(phase));
        env.submit('{running});
        wait_phase(env, running, phase_e'(phase), 150_000, seen);
        $display("%s: phase seen %0d at cycle %0d", where, seen, env.ctrl.cycle);
        hsl_tb_log::check(seen, {where, ": phase not seen before the time-out"});
        abort(env, running.sq_index);
        $display("%s: abort at cycle %0d", where, env.ctrl.cycle);
        running.expect_job(JOB_ABORTED, ERR_ABORTED, CLASS_NONE, 0);
        env.submit('{after});
        env.collect('{running, after}, where, 1_000_000);
      end

      // after the completion: no effect on that job, and the index is held as pending
      begin
        hsl_tb_job done = same_image_job(env, image, 1, 100, 200);
        env.submit('{done});
        env.collect('{done}, {name, " (completed)"}, 400_000);
        env.wait_cycles(200);
        abort(env, done.sq_index);
        env.regs.expect_reg(REG_ABORT_STATUS, 32'h8000_0000 | done.sq_index,
                            "ABORT_STATUS after aborting a completed entry");
        env.regs.expect_reg(REG_SQ_HEAD, env.host.sq_tail, "SQ_HEAD after a late abort");
        env.regs.expect_reg(REG_CQ_TAIL, env.host.cq_head, "CQ_TAIL after a late abort");
      end
    endtask
  endclass

  // An abort after a job's last result while its completion waits on a full
  // ring, which has no effect, and an abort of a job whose image prefetch has
  // failed, which completes it as ABORTED.
  class top_abort_late extends hsl_tb_test;
    function new();
      super.new("top_abort_late");
      watchdog_cycles = 3_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job first = random_job(env, 1, 200, 400);
      hsl_tb_job late;
      hsl_tb_job running;
      hsl_tb_job failing;
      hsl_tb_job again;
      bit [31:0] data = 0;
      bit seen = 0;

      // a two-entry completion ring is full once the first entry is written
      env.setup(2'b00, 4, 1);
      env.submit('{first});
      for (int n = 0; n < 100_000 && !seen; n++) begin
        bit [255:0] entry;
        @(posedge env.ctrl.clk);
        entry = env.mem.read_word(env.cq_base);
        seen  = entry[56];
      end
      hsl_tb_log::check(seen, {name, ": first completion not written"});
      late = same_image_job(env, first, 2, 200, 400);
      env.submit('{late});

      // STATUS.CQ_FULL is already set, so the last record header marks the end
      // of the job's results, and its B response comes well within the wait
      seen = 0;
      for (int n = 0; n < 400_000 && !seen; n++) begin
        @(posedge env.ctrl.clk);
        seen = !env.scoreboard.header_unwritten(late, 0) &&
            !env.scoreboard.header_unwritten(late, 1);
      end
      hsl_tb_log::check(seen, {name, ": records of the second job not written"});
      env.wait_cycles(2000);
      env.regs.read_ok(REG_STATUS, data);
      hsl_tb_log::check(data[2], {name, ": STATUS.CQ_FULL not set with the ring full"});
      abort(env, late.sq_index);
      env.regs.expect_reg(REG_ABORT_STATUS, 0,
                          "ABORT_STATUS after aborting a job past its results");
      env.collect('{first, late}, {name, " (completion held)"}, 400_000);

      // the prefetch of the next job's image fails while a long job runs
      running = random_job(env, 5, 500, 700);
      failing = random_job(env, 2, 200, 400);
      running.place(env.mem, env.alloc, env.monitor);
      failing.place(env.mem, env.alloc, env.monitor);
      env.slave.add_error(failing.bin_address + failing.bin_size - 32,
                          failing.bin_address + failing.bin_size, 2'b10, 1, 0);
      env.submit('{running, failing});
      seen = 0;
      for (int n = 0; n < 400_000 && !seen; n++) begin
        @(posedge env.ctrl.clk);
        seen = env.axi.rvalid === 1'b1 && env.axi.rready === 1'b1 && env.axi.rresp === 2'b10;
      end
      hsl_tb_log::check(seen, {name, ": no error response on the prefetch"});
      abort(env, failing.sq_index);
      failing.expect_job(JOB_ABORTED, ERR_ABORTED, CLASS_NONE, 1);
      env.collect('{running, failing}, {name, " (failed prefetch)"}, 1_500_000);

      // the same image once the memory answers
      env.slave.error_ranges.delete();
      again = same_image_job(env, failing, 2, 200, 400);
      env.submit('{again});
      env.collect('{again}, {name, " (after)"}, 400_000);
    endtask
  endclass

  // Reads of an aborted job after the abort is accepted, taken as the ABORT
  // write's B. The job is aborted while its image loads (on an idle block, behind
  // a job of another split, and as a prefetch behind a running job) and while an
  // anchor load of its first tile or of a later tile is outstanding.
  class top_abort_reads extends hsl_tb_test;
    localparam int IMAGE_UNITS = 120;
    localparam int LATENCY = 200;

    function new();
      super.new("top_abort_reads");
      watchdog_cycles = 1_500_000;
    endfunction

    // Tiles read end to end on a line of four 100-base vertices, with 48 anchors
    // each, so that each anchor load takes three or four bursts. The line is new,
    // on an image padded to 120 units, or the placed image of another job.
    function hsl_tb_job line_job(hsl_tb_env env, int tiles, hsl_tb_job source = null);
      hsl_bin_graph graph = (source == null) ? line_graph(env.random, 4, 100) : source.graph;
      hsl_tb_job job = env.new_job(env.default_params(), graph);
      for (int t = 0; t < tiles; t++)
      job.add_tile(line_tile(env.random, graph, 48, 16, 400, 32'h1000 * job.tag + t));
      if (source == null) begin
        job.image_bytes_override = 32 * IMAGE_UNITS;
        job.place(env.mem, env.alloc, env.monitor);
      end else begin
        job.bin_address = source.bin_address;
        job.bin_size = source.bin_size;
        job.generation = source.generation;
        set_split(job, source.anchor_banks, source.ir_banks, source.seq_banks,
                  source.topo_banks);
        job.place(env.mem, env.alloc, env.monitor, 1);
      end
      return job;
    endfunction

    task wait_offer(hsl_tb_env env, longint lo, longint hi, output bit seen);
      longint start = env.ctrl.cycle;
      seen = 0;
      while (!seen && env.ctrl.cycle - start < 400_000) begin
        @(posedge env.ctrl.clk);
        seen = env.axi.arvalid === 1'b1 && env.axi.araddr >= lo && env.axi.araddr < hi;
      end
    endtask

    task abort_job(hsl_tb_env env, hsl_tb_job job, string where, bit before_start,
                   output longint abort_b);
      abort(env, job.sq_index);
      env.wait_cycles(1);
      abort_b = env.monitor.register_b(REG_ABORT);
      $display("%s: ABORT of job %0d, its B at cycle %0d", where, job.tag, abort_b);
      job.expect_job(JOB_ABORTED, ERR_ABORTED, CLASS_NONE, before_start);
    endtask

    // Cycle of the last beat of the first or of the last read burst that starts in a range.
    function longint read_back(hsl_tb_env env, longint lo, longint hi, bit last);
      longint found = -1;
      foreach (env.monitor.read_events[n]) begin
        hsl_tb_read_event entry = env.monitor.read_events[n];
        if (entry.address < lo || entry.address >= hi || entry.last_cycle < 0) continue;
        if (found < 0 || (last ? entry.last_cycle > found : entry.last_cycle < found))
          found = entry.last_cycle;
      end
      return found;
    endfunction

    // Reads of the job's tile table, anchors and query offered after a cycle.
    function int reads_after(hsl_tb_env env, hsl_tb_job job, longint cycle);
      int count = 0;
      foreach (env.monitor.read_events[n]) begin
        hsl_tb_read_event entry = env.monitor.read_events[n];
        if (entry.offer_cycle <= cycle) continue;
        if (entry.address >= job.tile_table_address
            && entry.address < job.tile_table_address + 32 * job.tiles.size())
          count++;
        else if (in_job_loads(job, entry.address)) count++;
      end
      return count;
    endfunction

    // Bytes of the job's image read in bursts offered after a cycle.
    function longint image_bytes_after(hsl_tb_env env, hsl_tb_job job, longint cycle);
      longint bytes = 0;
      foreach (env.monitor.read_events[n])
      if (env.monitor.read_events[n].offer_cycle > cycle
          && env.monitor.read_events[n].address >= job.bin_address
          && env.monitor.read_events[n].address < job.bin_address + job.bin_size)
        bytes += 32 * env.monitor.read_events[n].beats;
      return bytes;
    endfunction

    // Aborts the job once a read in [lo, hi) is offered and collects the jobs.
    // The first burst of the range (or the last, with last set) must come back
    // after the ABORT's B, so that the abort met the phase it was meant for.
    task abort_at_offer(hsl_tb_env env, hsl_tb_job job, hsl_tb_job jobs[$], longint lo,
                        longint hi, longint collect_cycles, bit last, int cover_phase,
                        string where, output longint abort_b, input bit before_start = 1);
      longint back;
      bit seen;
      wait_offer(env, lo, hi, seen);
      hsl_tb_log::check(seen, $sformatf("%s: no read of %h to %h seen", where, lo, hi));
      hsl_tb_cover_points::phase = cover_phase;
      abort_job(env, job, where, before_start, abort_b);
      env.collect(jobs, where, collect_cycles);
      back = read_back(env, lo, hi, last);
      hsl_tb_log::check(back > abort_b, $sformatf(
                        "%s: %s burst of %h to %h back at cycle %0d, before the ABORT's B",
                        where, last ? "last" : "first", lo, hi, back));
      check_abort_reads(env, job, abort_b, where);
    endtask

    task body(hsl_tb_env env);
      hsl_tb_job first;
      hsl_tb_job running;
      hsl_tb_job loading;
      hsl_tb_job changed;
      hsl_tb_job after;
      longint abort_b;
      longint mark;
      string where;
      env.setup(2'b00);
      env.slave.fixed_latency(LATENCY);
      env.monitor.log_reads = 1;

      // the first job's own image load on an idle block
      where = {name, " (image load)"};
      first = line_job(env, 2);
      env.submit('{first});
      abort_at_offer(env, first, '{first}, first.bin_address, first.bin_address + first.bin_size,
                     400_000, 1, hsl_tb_cover_points::PHASE_RUNNING, where, abort_b);

      // an anchor load of a job whose new image was prefetched behind a running job
      where = {name, " (anchor load)"};
      running = line_job(env, 1, first);
      loading = line_job(env, 2);
      env.submit('{running, loading});
      abort_at_offer(env, loading, '{running, loading}, loading.anchor_address[0],
                     loading.anchor_address[0] + 16 * loading.tiles[0].anchors.size(), 600_000, 0,
                     PHASE_LOAD, where, abort_b);

      // a job of another split, whose image loads after the running job's records
      where = {name, " (split change)"};
      running = line_job(env, 1, first);
      changed = line_job(env, 2);
      set_split(changed, 2, 8, 2, 4);
      env.submit('{running, changed});
      abort_at_offer(env, changed, '{running, changed}, changed.bin_address,
                     changed.bin_address + changed.bin_size, 600_000, 1,
                     hsl_tb_cover_points::PHASE_RUNNING, where, abort_b);

      // the prefetch of a new image while a job of three tiles loads on
      where = {name, " (prefetch)"};
      running = line_job(env, 3, first);
      loading = line_job(env, 2);
      env.submit('{running, loading});
      abort_at_offer(env, loading, '{running, loading}, loading.bin_address,
                     loading.bin_address + loading.bin_size, 600_000, 1,
                     hsl_tb_cover_points::PHASE_RUNNING, where, abort_b);
      hsl_tb_log::check(reads_after(env, running, abort_b) > 0, $sformatf(
                        "%s: no read of running job %0d after the ABORT's B at cycle %0d", where,
                        running.tag, abort_b));

      // tile 1 of three in Load, with a job behind it on the image whose prefetch
      // was aborted, which must load again. Tile 0 may have written its record
      // by then, which the scoreboard takes.
      where = {name, " (later tile)"};
      running = line_job(env, 3, first);
      after = line_job(env, 1, loading);
      mark = env.monitor.cycle;
      env.submit('{running, after});
      abort_at_offer(env, running, '{running, after}, running.anchor_address[1],
                     running.anchor_address[1] + 16 * running.tiles[1].anchors.size(), 600_000, 0,
                     PHASE_LOAD, where, abort_b, 0);
      hsl_tb_log::check(reads_after(env, after, abort_b) > 0, $sformatf(
                        "%s: no read of job %0d after the ABORT's B at cycle %0d", where,
                        after.tag, abort_b));
      hsl_tb_log::check(image_bytes_after(env, loading, mark) >= loading.bin_size, $sformatf(
                        "%s: %0d bytes of the aborted prefetch's image read again, %0d expected",
                        where, image_bytes_after(env, loading, mark), loading.bin_size));

      // the image of the split change once more, which loads again and runs
      after = line_job(env, 1, changed);
      env.submit('{after});
      env.collect('{after}, {name, " (after)"}, 400_000);
    endtask
  endclass

  // Aborts drawn at random points of random jobs, in batches of one to three
  // jobs on new and reused bins with random latency and backpressure. The
  // outcome of an aborted job is taken from what the memory port saw by the
  // ABORT's B. Then a completion write fails with a random response on a
  // random entry, and a job runs after reset.
  class top_abort_random extends hsl_tb_test;
    typedef enum int {
      POINT_NONE,
      POINT_QUEUED,
      POINT_WAITING,
      POINT_FETCHING,
      POINT_IMAGE,
      POINT_LOAD,
      POINT_EXECUTING,
      POINT_WRITING
    } point_e;
    localparam int POINTS = 8;
    localparam int EXTRA_BATCHES = 6;
    localparam longint POINT_CYCLES = 400_000;

    hsl_tb_job images[$];  // jobs whose placed images later jobs may name
    longint tiles_counted;
    int jobs_counted;
    int aborts[POINTS];

    function new();
      super.new("top_abort_random");
      watchdog_cycles = 4_000_000;
    endfunction

    function string point_name(int point);
      string names[POINTS] = '{"none", "queued", "waiting", "fetching", "image load",
                               "tile load", "executing", "writing"};
      return names[point];
    endfunction

    // Up to three tiles of 100 to 400 bases, on a new bin or on the image of
    // the source job.
    function hsl_tb_job draw_job(hsl_tb_env env, bit fresh, hsl_tb_job source = null,
                                 int min_tiles = 1);
      hsl_tb_job job;
      int tiles = env.random.range(min_tiles, 3);
      if (source == null && !fresh && images.size() > 0)
        source = images[env.random.below(images.size())];
      if (source == null) begin
        job = random_job(env, tiles, 100, 400);
        roomy_split(env, job);
        job.place(env.mem, env.alloc, env.monitor);
        images.push_back(job);
      end else job = same_image_job(env, source, tiles, 100, 400);
      return job;
    endfunction

    function void draw_memory(hsl_tb_env env, string where);
      env.slave.min_latency = 1;
      env.slave.max_latency = env.random.range(1, 200);
      env.slave.ready_percent = env.random.range(40, 100);
      env.slave.valid_percent = env.random.range(50, 100);
      $display("%s: latency 1 to %0d, ready %0d%%, valid %0d%%", where, env.slave.max_latency,
               env.slave.ready_percent, env.slave.valid_percent);
    endfunction

    // True once the completion entry of the job that many places behind the
    // host's head carries the phase of its pass.
    function bit completed(hsl_tb_env env, int behind);
      int index = env.host.cq_head + behind;
      bit phase = env.host.phase ^ (index >= env.host.cq_entries());
      bit [255:0] entry = env.mem.read_word(env.host.cq_base
                                            + 32 * (index % env.host.cq_entries()));
      return entry[56] == phase;
    endfunction

    // Waits for the point at which the target is aborted. Returns with seen
    // clear when the target completed first.
    task wait_point(hsl_tb_env env, int point, hsl_tb_job jobs[$], int position, int tile,
                    int op, output bit seen);
      hsl_tb_job target = jobs[position];
      longint start = env.ctrl.cycle;
      longint taken = 0;
      bit armed = 0;
      bit read;
      seen = 0;
      while (!seen && env.ctrl.cycle - start < POINT_CYCLES && !completed(env, position)) begin
        @(posedge env.ctrl.clk);
        read = env.axi.arvalid === 1'b1;
        case (point)
          POINT_WAITING: seen = read && in_job_loads(jobs[0], env.axi.araddr);
          POINT_FETCHING:
          seen = read && in_range(env.axi.araddr, env.host.sq_base + 64 * target.sq_index, 64);
          POINT_IMAGE: seen = read && in_range(env.axi.araddr, target.bin_address, target.bin_size);
          POINT_LOAD:
          seen = read && in_range(env.axi.araddr, target.anchor_address[tile], 32);
          POINT_EXECUTING: begin
            if (armed) seen = hsl_tb_phase_pkg::taken[op] != taken;
            else if (read && in_range(env.axi.araddr, target.anchor_address[tile], 32)) begin
              armed = 1;
              taken = hsl_tb_phase_pkg::taken[op];
            end
          end
          POINT_WRITING:
          seen = env.axi.awvalid === 1'b1 && in_range(env.axi.awaddr, target.record_address[tile],
                                                      target.record_slot[tile]);
          default: seen = 0;
        endcase
      end
    endtask

    task abort_now(hsl_tb_env env, hsl_tb_job target, output longint abort_b);
      abort(env, target.sq_index);
      env.wait_cycles(1);
      abort_b = env.monitor.register_b(REG_ABORT);
    endtask

    // First AW offer into each record slot of the job, or -1.
    function void record_offers(hsl_tb_env env, hsl_tb_job job, ref longint offers[$]);
      offers.delete();
      foreach (job.tiles[t]) begin
        longint first = -1;
        foreach (env.monitor.write_events[n])
        if (in_range(env.monitor.write_events[n].address, job.record_address[t],
                     job.record_slot[t]) && (first < 0
                                             || env.monitor.write_events[n].offer_cycle < first))
          first = env.monitor.write_events[n].offer_cycle;
        offers.push_back(first);
      end
    endfunction

    // A record begun by the ABORT's B is written in full, and no other record
    // slot of the job is written at all.
    function void check_records(hsl_tb_env env, hsl_tb_job job, longint abort_b,
                                longint offers[$], string where);
      foreach (job.tiles[t]) begin
        longint bad;
        if (offers[t] > abort_b)
          hsl_tb_log::fail($sformatf(
                           "%s: record write of tile %0d of job %0d offered at cycle %0d, after the ABORT's B at cycle %0d",
                           where, t, job.tag, offers[t], abort_b));
        else if (offers[t] >= 0)
          hsl_tb_log::check(!env.scoreboard.header_unwritten(job, t), $sformatf(
                            "%s: record of tile %0d of job %0d begun at cycle %0d has no header",
                            where, t, job.tag, offers[t]));
        else if (!env.mem.guard_intact(job.record_address[t], 0, job.record_slot[t], bad))
          hsl_tb_log::fail($sformatf("%s: byte %0d of the record slot of tile %0d written", where,
                                     bad - job.record_address[t], t));
      end
    endfunction

    // Waits for the target's completion, sets what it must hold from the
    // record writes begun by the ABORT's B, and collects it. When every record
    // had begun, the abort may have come after the job's last result, which
    // leaves the job as it was, so the entry's status picks which of the two
    // outcomes is checked.
    task collect_target(hsl_tb_env env, hsl_tb_job job, longint abort_b, string where);
      longint offers[$];
      longint start = env.ctrl.cycle;
      int begun = 0;
      while (!completed(env, 0) && env.ctrl.cycle - start < 1_500_000)
        env.wait_cycles(16);
      record_offers(env, job, offers);
      foreach (offers[t]) if (offers[t] >= 0 && offers[t] <= abort_b) begun++;
      if (begun == job.tiles.size()) begin
        bit [255:0] entry = env.mem.read_word(env.host.cq_base + 32 * env.host.cq_head);
        $display("%s: every record of job %0d begun by the ABORT's B, completion status %0d",
                 where, job.tag, entry[39:32]);
        if (entry[39:32] != JOB_ABORTED) job.job_status = 0;
      end
      tiles_counted += (job.job_status == 0) ? job.tiles.size() : begun;
      $display("%s: job %0d, %0d of %0d records begun by the ABORT's B at cycle %0d", where,
               job.tag, begun, job.tiles.size(), abort_b);
      env.collect('{job}, where, 100_000);
      check_abort_reads(env, job, abort_b, where);
      check_records(env, job, abort_b, offers, where);
    endtask

    // One batch: the jobs are drawn, the target is aborted at its point, and
    // every completion is checked in submission order.
    task batch(hsl_tb_env env, int number, int point);
      hsl_tb_job jobs[$];
      hsl_tb_job target;
      string where = $sformatf("%s (batch %0d, %s)", name, number, point_name(point));
      int count = env.random.range(point == POINT_WAITING ? 2 : 1, 3);
      int position = 0;
      int tile;
      int op = 0;
      bit seen = 1;
      bit before_start;
      longint abort_b = -1;
      bit [31:0] data;

      // JOBS OF THE BATCH
      if (point == POINT_WAITING) position = env.random.range(1, count - 1);
      else if (point != POINT_EXECUTING) position = env.random.below(count);
      // A target aborted while writing has a later tile to drop.
      for (int n = 0; n < count; n++) begin
        if (n == position + 1 && point != POINT_NONE && env.random.chance(50))
          jobs.push_back(draw_job(env, 0, jobs[position]));
        else if (n == position && point == POINT_WRITING)
          jobs.push_back(draw_job(env, env.random.chance(40), null, 2));
        else jobs.push_back(draw_job(env, (n == position && point == POINT_IMAGE)
                                          || env.random.chance(40)));
      end
      target = jobs[position];
      tile = env.random.below(target.tiles.size());
      op = env.random.below(4);
      draw_memory(env, where);
      foreach (jobs[n])
      $display("%s: job %0d of %0d tiles on image %h%s", where, jobs[n].tag, jobs[n].tiles.size(),
               jobs[n].bin_address, n == position && point != POINT_NONE ? ", the target" : "");

      // SUBMISSION AND ABORT
      foreach (jobs[n]) jobs[n].sq_index = env.host.place_descriptor(jobs[n].descriptor());
      if (point == POINT_QUEUED) begin
        hsl_tb_cover_points::phase = hsl_tb_cover_points::PHASE_IDLE;
        abort_now(env, target, abort_b);
        env.regs.expect_reg(REG_ABORT_STATUS, 32'h8000_0000 | target.sq_index,
                            "ABORT_STATUS with an unsubmitted entry aborted");
      end
      // The wait starts with the doorbell write, whose B may come after the
      // first fetch is offered.
      hsl_tb_cover_points::phase = hsl_tb_cover_points::PHASE_RUNNING;
      if (point > POINT_QUEUED) begin
        fork
          env.host.ring_doorbell();
          wait_point(env, point, jobs, position, tile, op, seen);
        join
        case (point)
          POINT_LOAD: hsl_tb_cover_points::phase = PHASE_LOAD;
          POINT_EXECUTING: hsl_tb_cover_points::phase = PHASE_CHAIN + op;
          POINT_WRITING: hsl_tb_cover_points::phase = PHASE_WRITEBACK;
          default: ;
        endcase
        if (seen) begin
          abort_now(env, target, abort_b);
          env.regs.read_ok(REG_ABORT_STATUS, data);
          if (point == POINT_WAITING || point == POINT_FETCHING)
            hsl_tb_log::check(data == 0 || data == (32'h8000_0000 | target.sq_index), $sformatf(
                              "%s: ABORT_STATUS %h after aborting entry %0d", where, data,
                              target.sq_index));
          else
            hsl_tb_log::equal(data, 0, {where, ": ABORT_STATUS after aborting a held job"});
        end else begin
          $display("%s: job %0d completed before the point", where, target.tag);
          hsl_tb_log::check(point == POINT_EXECUTING, {where, ": point not reached"});
        end
      end else env.host.ring_doorbell();
      if (point != POINT_NONE && seen) begin
        $display("%s: ABORT of job %0d (tile %0d, operation %0d), its B at cycle %0d", where,
                 target.tag, tile, op, abort_b);
        before_start = point inside {POINT_QUEUED, POINT_WAITING, POINT_FETCHING, POINT_IMAGE};
        target.expect_job(JOB_ABORTED, ERR_ABORTED, CLASS_NONE, before_start);
        aborts[point]++;
      end

      // COMPLETIONS IN SUBMISSION ORDER
      // Later jobs of the batch are fetched before the first is collected, so
      // the ring traffic is counted once the batch is in.
      env.check_traffic = 0;
      foreach (jobs[n]) begin
        if (jobs[n] == target && abort_b >= 0) collect_target(env, target, abort_b, where);
        else begin
          env.collect('{jobs[n]}, where, 1_500_000);
          tiles_counted += jobs[n].tiles.size();
        end
        jobs_counted++;
      end
      env.check_traffic = 1;
      hsl_tb_log::equal(env.monitor.read_bytes[1], 64 * jobs_counted, {
                        where, ": job descriptor bytes read"});
      hsl_tb_log::equal(env.monitor.write_bytes[7], 32 * jobs_counted, {
                        where, ": completion bytes written"});
      env.regs.expect_reg(REG_ABORT_STATUS, 0, "ABORT_STATUS at the end of a batch");
    endtask

    // The rings once the block is idle.
    task check_rings(hsl_tb_env env, string where);
      bit [31:0] tail;
      for (int n = 0; n < 1000; n++) begin
        env.regs.read_ok(REG_CQ_TAIL, tail);
        if (tail[11:0] == env.host.cq_head) break;
      end
      hsl_tb_log::equal(tail[11:0], env.host.cq_head, {where, ": CQ_TAIL at the end"});
      env.regs.expect_reg(REG_SQ_HEAD, env.host.sq_tail, "SQ_HEAD at the end");
      env.regs.expect_reg(REG_ABORT_STATUS, 0, "ABORT_STATUS at the end");
      env.regs.expect_reg(REG_STATUS, 0, "STATUS at the end");
      env.regs.expect_reg(REG_FATAL, 0, "FATAL at the end");
      env.regs.expect_reg(REG_IRQ_STATUS, 1, "IRQ_STATUS at the end");
    endtask

    // A completion write of a random entry fails. From its B nothing more may
    // be written, the fatal state holds, and the slots stay held.
    task completion_error(hsl_tb_env env);
      hsl_tb_job jobs[$];
      hsl_tb_write_event failed;
      int count = env.random.range(2, 5);
      int entry = env.random.below(count);
      bit [1:0] resp = env.random.chance(50) ? 2'b10 : 2'b11;
      string where = $sformatf("%s (completion entry %0d)", name, entry);
      longint address;

      env.reset(8);
      env.slave.error_ranges.delete();
      env.wait_cycles(4);
      env.cq_base += 40'h1_0000;
      env.check_traffic = 0;
      env.setup(2'b11, 3, 3);
      draw_memory(env, where);
      for (int n = 0; n < count; n++) jobs.push_back(draw_job(env, env.random.chance(40)));
      address = env.cq_base + 32 * entry;
      env.slave.add_error(address, address + 32, resp, 0, 1);
      $display("%s: %0d jobs, response %0d on entry %0d", where, count, resp, entry);
      env.submit(jobs);
      for (int n = 0; n < entry; n++) env.collect('{jobs[n]}, where, 1_500_000);

      wait_failed_b(env, entry, resp, where, 1_500_000, failed);
      if (failed == null) return;
      watch_halt(env, failed, entry, entry + 1, (entry + 3 < count) ? entry + 3 : count, where);
      env.check_traffic = 1;
    endtask

    task body(hsl_tb_env env);
      int order[$];
      hsl_tb_job after;
      env.setup(2'b00);
      env.monitor.log_reads = 1;
      env.regs.write_ok(REG_PRF_CTRL, 1);
      env.monitor.clear_counts();
      env.jobs_collected = 0;

      // every point once in a drawn order, then a few drawn points
      for (int point = 0; point < POINTS; point++) order.push_back(point);
      for (int n = order.size() - 1; n > 0; n--) begin
        int other = env.random.below(n + 1);
        int kept = order[n];
        order[n] = order[other];
        order[other] = kept;
      end
      for (int n = 0; n < EXTRA_BATCHES; n++) order.push_back(env.random.range(1, POINTS - 1));
      foreach (order[n]) batch(env, n, order[n]);

      check_rings(env, name);
      check_counters(env, tiles_counted, jobs_counted, name);
      for (int point = 1; point < POINTS; point++)
      $display("%s: %0d aborts %s", name, aborts[point], point_name(point));

      completion_error(env);

      // a job after reset
      env.reset(8);
      env.slave.error_ranges.delete();
      env.wait_cycles(4);
      env.cq_base += 40'h1_0000;
      env.monitor.clear_counts();
      env.jobs_collected = 0;
      env.setup(2'b00);
      after = draw_job(env, 0);
      env.submit('{after});
      env.collect('{after}, {name, " (after reset)"}, 1_500_000);
    endtask
  endclass

  // ==========================================================================
  // FATAL ERRORS AND BAD INPUTS
  // ==========================================================================

  // Error responses on a submission ring read and on a completion write.
  class top_fatal extends hsl_tb_test;
    function new();
      super.new("top_fatal");
      watchdog_cycles = 1_200_000;
    endfunction

    task wait_fatal(hsl_tb_env env, string where);
      bit [31:0] data = 0;
      for (int n = 0; n < 20_000 && !data[1]; n++) env.regs.read_ok(REG_STATUS, data);
      hsl_tb_log::check(data[1], {where, ": STATUS.FATAL never set"});
    endtask

    task body(hsl_tb_env env);
      hsl_tb_job held;
      hsl_tb_job broken;
      hsl_tb_job later;
      hsl_tb_completion entry;
      bit [31:0] data;
      env.check_traffic = 0;

      // submission read error after one good job is held: that job still completes
      env.setup(2'b10);
      held = random_job(env, 2, 400, 700);
      broken = random_job(env, 1, 200, 300);
      later = random_job(env, 1, 200, 300);
      held.place(env.mem, env.alloc, env.monitor);
      broken.place(env.mem, env.alloc, env.monitor);
      env.slave.add_error(env.sq_base + 64, env.sq_base + 128, 2'b10, 1, 0);
      env.submit('{held, broken, later});
      wait_fatal(env, {name, " (submission)"});
      env.regs.expect_reg(REG_FATAL, 1, "FATAL code after a submission read error");
      env.regs.read_ok(REG_IRQ_STATUS, data);
      hsl_tb_log::check(data[1], "IRQ_STATUS.FATAL after a submission read error");
      env.regs.write_ok(REG_IRQ_STATUS, 32'h2);
      env.regs.read_ok(REG_IRQ_STATUS, data);
      hsl_tb_log::check(data[1], "IRQ_STATUS.FATAL cleared by a write");
      env.collect('{held}, {name, " (held job)"}, 600_000);
      env.wait_cycles(2000);
      hsl_tb_log::equal(env.axil.irq, 1, "irq held by FATAL");
      env.regs.expect_reg(REG_SQ_HEAD, 1, "SQ_HEAD stays at the entry whose read failed");
      hsl_tb_log::equal(env.monitor.read_bytes[3] + env.monitor.read_bytes[4], anchor_query_bytes(
                        held), "no load of the jobs after the failed entry");

      // completion write error after reset: nothing more is written
      env.reset(8);
      env.slave.error_ranges.delete();
      env.wait_cycles(4);
      env.cq_base += 40'h1_0000;
      env.setup(2'b10);
      env.slave.add_error(env.cq_base, env.cq_base + 32, 2'b11, 0, 1);
      held = random_job(env, 1, 300, 500);
      later = random_job(env, 1, 300, 500);
      env.submit('{held, later});
      wait_fatal(env, {name, " (completion)"});
      env.regs.expect_reg(REG_FATAL, 2, "FATAL code after a completion write error");
      env.wait_cycles(30_000);
      env.regs.expect_reg(REG_CQ_TAIL, 0, "CQ_TAIL stays at the entry whose write failed");
      begin
        int after_error = 0;
        foreach (env.monitor.write_events[n])
        if (env.monitor.write_events[n].address >= env.cq_base + 32
            && env.monitor.write_events[n].address < env.cq_base + 32 * 16)
          after_error++;
        hsl_tb_log::equal(after_error, 0, "completion writes after a completion write error");
      end
      hsl_tb_log::equal(env.axil.irq, 1, "irq held by FATAL after a completion error");
    endtask

    static function longint anchor_query_bytes(hsl_tb_job job);
      longint total = 0;
      foreach (job.tiles[t])
      total += hsl_bin_graph::pad32(16 * job.tiles[t].anchors.size()) + hsl_bin_graph::pad32((
          job.tiles[t].query.size() + 3) / 4);
      return total;
    endfunction
  endclass

  // Error responses that cannot be charged to a job. On the B of a completion
  // entry (entry 0 with each response code, and entry 1 while a later job is
  // writing its records) nothing more may be written and the slots stay held
  // until reset. On a submission ring read the jobs already held still complete.
  // A normal job runs after the last reset.
  class top_fatal_halt extends hsl_tb_test;
    localparam int JOBS = 5;

    function new();
      super.new("top_fatal_halt");
      watchdog_cycles = 1_500_000;
    endfunction

    // Five jobs on one bin, one tile each except the fourth.
    function void bin_jobs(hsl_tb_env env, int fourth_tiles, ref hsl_tb_job jobs[$]);
      jobs.delete();
      jobs.push_back(random_job(env, 1, 200, 400));
      roomy_split(env, jobs[0]);
      jobs[0].place(env.mem, env.alloc, env.monitor);
      for (int n = 1; n < JOBS; n++)
      jobs.push_back(same_image_job(env, jobs[0], (n == 3) ? fourth_tiles : 1, 200, 400));
    endfunction

    // Completion entry 0 fails with three jobs held on rings of eight entries.
    task halt_case(hsl_tb_env env, bit [1:0] resp, string where);
      hsl_tb_job jobs[$];
      hsl_tb_write_event failed;
      env.setup(2'b11, 3, 3);
      env.slave.add_error(env.cq_base, env.cq_base + 32, resp, 0, 1);
      bin_jobs(env, 1, jobs);
      env.submit(jobs);
      wait_failed_b(env, 0, resp, where, 600_000, failed);
      if (failed == null) return;
      watch_halt(env, failed, 0, 3, 3, where);
    endtask

    // Completion entry 1 fails on a ring of two entries. The host keeps the
    // ring full after entry 0 until the fourth job, of three tiles, has issued
    // a record write, and then frees it, so that the failed B falls while that
    // job still has records to write.
    task later_entry_case(hsl_tb_env env, bit [1:0] resp, string where);
      hsl_tb_job jobs[$];
      hsl_tb_job writing;
      hsl_tb_write_event failed;
      hsl_tb_completion entry = new();
      longint start;
      int issued = 0;
      bit seen = 0;

      env.setup(2'b11, 3, 1);
      env.slave.add_error(env.cq_base + 32, env.cq_base + 64, resp, 0, 1);
      bin_jobs(env, 3, jobs);
      writing = jobs[3];
      env.submit(jobs);

      // entry 0 as the model gives it, with its completion bit cleared
      start = env.ctrl.cycle;
      while (!seen && env.ctrl.cycle - start < 600_000) begin
        @(posedge env.ctrl.clk);
        entry.bits = env.mem.read_word(env.cq_base);
        seen = entry.phase() == env.host.phase;
      end
      hsl_tb_log::check(seen, {where, ": completion entry 0 not written"});
      env.scoreboard.check_job(jobs[0], seen ? entry : null, env.host.phase, where);
      env.host.advance_head();
      env.check_order(jobs[0], where);
      wait_cq_tail(env, 1, {where, " (entry 0)"});
      env.regs.write_ok(REG_IRQ_STATUS, 32'h1);
      env.wait_cycles(2);
      hsl_tb_log::equal(env.axil.irq, 0, {where, ": irq after IRQ_STATUS.COMPLETION is cleared"});

      // free the ring at the fourth job's first record write
      seen = 0;
      start = env.ctrl.cycle;
      while (!seen && env.ctrl.cycle - start < 600_000) begin
        @(posedge env.ctrl.clk);
        seen = env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1
            && in_job_records(writing, env.axi.awaddr);
      end
      hsl_tb_log::check(seen, {where, ": no record write of the fourth job"});
      env.regs.write_ok(REG_CQ_HEAD, env.host.cq_head);

      wait_failed_b(env, 1, resp, where, 600_000, failed);
      if (failed == null) return;
      foreach (writing.tiles[t])
      foreach (env.monitor.write_events[n])
      if (env.monitor.write_events[n].aw_cycle < failed.b_cycle
          && env.monitor.write_events[n].address == writing.record_address[t])
        issued++;
      $display("%s: %0d of %0d record headers of job %0d issued before the failed B", where,
               issued, writing.tiles.size(), writing.tag);
      hsl_tb_log::check(issued < writing.tiles.size(), $sformatf(
                        "%s: every record of job %0d written before the failed B", where,
                        writing.tag));
      watch_halt(env, failed, 1, 4, 4, where);
    endtask

    // Submission entry 2 fails with jobs 0 and 1 held. Both complete as the
    // model gives them, no further entry is read, and nothing else is loaded
    // or written.
    task submission_case(hsl_tb_env env, bit [1:0] resp, string where);
      hsl_tb_job jobs[$];
      bit [31:0] data = 0;
      longint irq_low = 0;
      longint bad;
      env.check_traffic = 0;
      env.setup(2'b11, 3, 3);
      env.slave.add_error(env.sq_base + 128, env.sq_base + 192, resp, 1, 0);
      bin_jobs(env, 1, jobs);
      env.submit(jobs);

      for (int n = 0; n < 20_000 && !data[1]; n++) env.regs.read_ok(REG_STATUS, data);
      hsl_tb_log::check(data[1], {where, ": STATUS.FATAL not set after the failed read"});
      env.regs.expect_reg(REG_FATAL, 1, "FATAL code after a submission read error");
      env.collect('{jobs[0], jobs[1]}, where, 600_000);

      // FATAL alone holds irq once the completion bit is cleared
      wait_cq_tail(env, 2, where);
      env.regs.write_ok(REG_IRQ_STATUS, 32'h3);
      env.regs.expect_reg(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after clearing both bits");
      for (int n = 0; n < HALT_QUIET_CYCLES; n++) begin
        @(posedge env.ctrl.clk);
        if (env.axil.irq !== 1'b1) irq_low++;
      end
      hsl_tb_log::equal(irq_low, 0, {where, ": cycles with irq low after FATAL"});

      env.regs.expect_reg(REG_FATAL, 1, "FATAL code at the end of the watch");
      env.regs.read_ok(REG_STATUS, data);
      hsl_tb_log::check(data[2:0] == 3'b010, $sformatf(
                        "%s: STATUS %h with the held jobs complete, FATAL alone expected", where,
                        data));
      env.regs.expect_reg(REG_SQ_HEAD, 2, "SQ_HEAD at the entry whose read failed");
      env.regs.expect_reg(REG_CQ_TAIL, 2, "CQ_TAIL after the held jobs");
      hsl_tb_log::equal(env.axil.irq, 1, {where, ": irq at the end of the watch"});
      hsl_tb_log::equal(env.monitor.read_bytes[1], 3 * 64, {where, ": submission bytes read"});
      hsl_tb_log::equal(env.monitor.write_bytes[7], 2 * 32, {where, ": completion bytes written"});
      hsl_tb_log::equal(env.monitor.read_bytes[3] + env.monitor.read_bytes[4],
                        top_fatal::anchor_query_bytes(jobs[0])
                        + top_fatal::anchor_query_bytes(jobs[1]),
                        {where, ": anchor and query bytes of the held jobs alone"});
      for (int n = 2; n < JOBS; n++)
      if (!env.mem.guard_intact(jobs[n].record_address[0], 0, jobs[n].record_slot[0], bad))
        hsl_tb_log::fail($sformatf("%s: record slot of job %0d written at byte %0d", where,
                                   jobs[n].tag, bad - jobs[n].record_address[0]));
      env.check_traffic = 1;
    endtask

    // The host sees an entry before its B, which CQ_TAIL and
    // IRQ_STATUS.COMPLETION follow.
    task wait_cq_tail(hsl_tb_env env, int value, string where);
      bit [31:0] tail;
      int reads = 0;
      do begin
        env.regs.read_ok(REG_CQ_TAIL, tail);
        reads++;
      end while (tail[11:0] != value && reads < 1000);
      hsl_tb_log::equal(tail[11:0], value, {where, ": CQ_TAIL after the last entry seen"});
    endtask

    task restart(hsl_tb_env env);
      env.reset(8);
      env.slave.error_ranges.delete();
      env.wait_cycles(4);
      env.cq_base += 40'h1_0000;
      env.monitor.clear_counts();
      env.jobs_collected = 0;
      env.irq_rises.delete();
    endtask

    task body(hsl_tb_env env);
      hsl_tb_job normal;
      halt_case(env, 2'b10, {name, " (SLVERR)"});
      restart(env);
      halt_case(env, 2'b11, {name, " (DECERR)"});
      restart(env);
      later_entry_case(env, 2'b10, {name, " (entry 1)"});
      restart(env);
      submission_case(env, 2'b11, {name, " (submission)"});

      // a normal job after reset
      restart(env);
      env.regs.expect_reg(REG_FATAL, 0, "FATAL after reset");
      env.regs.expect_reg(REG_STATUS, 0, "STATUS after reset");
      env.setup(2'b11, 3, 3);
      normal = random_job(env, 1, 200, 400);
      roomy_split(env, normal);
      env.submit('{normal});
      env.collect('{normal}, {name, " (after reset)"}, 400_000);

      wait_cq_tail(env, env.host.cq_head, {name, " (after reset)"});
      env.wait_cycles(4);
      env.check_irq_after(env.cq_base, {name, " (after reset)"});
    endtask
  endclass

  // Bad magic in a bin image header, and descriptor checks in their stated order.
  class top_bin_format extends hsl_tb_test;
    function new();
      super.new("top_bin_format");
      watchdog_cycles = 800_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job bad_magic = random_job(env, 2, 200, 400);
      hsl_tb_job after = random_job(env, 1, 200, 400);
      hsl_tb_job both = random_job(env, 1, 200, 400);
      hsl_tb_job split = random_job(env, 1, 200, 400);
      env.setup(2'b00);
      bad_magic.place(env.mem, env.alloc, env.monitor);
      env.mem.write32(bad_magic.bin_address, 32'h424C_5349);
      bad_magic.expect_job(JOB_BAD_DESC, 8'h07, CLASS_TOPOLOGY);

      // K_RANGE comes before SPLIT_SUM
      both.params.k = 0;
      set_split(both, 4, 4, 2, 5);
      both.expect_job(JOB_BAD_DESC, 8'h01, CLASS_CHECK);
      set_split(split, 4, 4, 2, 5);
      split.expect_job(JOB_BAD_DESC, 8'h02, CLASS_CHECK);
      env.submit('{bad_magic, both, split, after});
      env.collect('{bad_magic, both, split, after}, name, 600_000);
    endtask
  endclass

  // Each descriptor check alone, and pairs of failing fields that show the
  // stated order, then a clean job on the same image. Last, jobs on an image
  // with a bad magic.
  class top_desc_checks extends hsl_tb_test;
    function new();
      super.new("top_desc_checks");
      watchdog_cycles = 800_000;
    endfunction

    // A one-tile job on the image, failing with the given code.
    function automatic hsl_tb_job failing(hsl_tb_env env, hsl_tb_job image, int tiles, int code);
      hsl_tb_job job = same_image_job(env, image, tiles, 100, 200);
      job.expect_job(JOB_BAD_DESC, code, CLASS_CHECK);
      return job;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job image = random_job(env, 1, 200, 400);
      hsl_tb_job jobs[$];
      hsl_tb_job job;
      hsl_tb_job after;
      hsl_tb_job bad_magic;
      hsl_tb_job again;
      hsl_tb_job mended;
      longint topology_half;
      longint topology_bytes;
      env.setup(2'b00);
      env.submit('{image});
      env.collect('{image}, {name, " (image)"}, 400_000);
      topology_half = env.scoreboard.bank_bytes * image.topo_banks;

      // K_RANGE ahead of KGC_RANGE
      job = failing(env, image, 1, ERR_K_RANGE);
      job.params.k = 5;
      job.params.kgc = 9;
      jobs.push_back(job);

      // KGC_RANGE above and below its range, and ahead of SPLIT_SUM
      job = failing(env, image, 1, ERR_KGC_RANGE);
      job.params.kgc = 9;
      jobs.push_back(job);
      job = failing(env, image, 1, ERR_KGC_RANGE);
      job.params.kgc = 0;
      set_split(job, 4, 4, 2, 5);
      jobs.push_back(job);

      // SPLIT_SUM ahead of ZERO_SIZE
      job = failing(env, image, 0, ERR_SPLIT_SUM);
      set_split(job, 4, 4, 2, 5);
      jobs.push_back(job);

      // ZERO_SIZE on the tile count and on the bin size, and ahead of PENALTY
      job = failing(env, image, 0, ERR_ZERO_SIZE);
      jobs.push_back(job);
      job = failing(env, image, 1, ERR_ZERO_SIZE);
      job.bin_size = 0;
      jobs.push_back(job);
      job = failing(env, image, 0, ERR_ZERO_SIZE);
      job.params.x = 0;
      jobs.push_back(job);

      // PENALTY on x, e1 and e2, and ahead of ALIGN
      job = failing(env, image, 1, ERR_PENALTY);
      job.params.x = 0;
      jobs.push_back(job);
      job = failing(env, image, 1, ERR_PENALTY);
      job.params.e1 = 0;
      jobs.push_back(job);
      job = failing(env, image, 1, ERR_PENALTY);
      job.params.e2 = 0;
      job.bin_address += 16;
      jobs.push_back(job);

      // ALIGN on the image address, the tile table address and the bin size,
      // and ahead of BIN_SIZE
      job = failing(env, image, 1, ERR_ALIGN);
      job.bin_address += 16;
      jobs.push_back(job);
      job = failing(env, image, 1, ERR_ALIGN);
      job.tile_table_address += 8;
      jobs.push_back(job);
      job = failing(env, image, 1, ERR_ALIGN);
      job.bin_size -= 16;
      jobs.push_back(job);
      job = failing(env, image, 1, ERR_ALIGN);
      job.bin_size = topology_half + 16;
      jobs.push_back(job);

      after = same_image_job(env, image, 2, 200, 400);
      jobs.push_back(after);
      foreach (jobs[n])
      $display("%s: job %0d expects code %0h", name, jobs[n].tag, jobs[n].job_code);
      env.submit(jobs);
      env.collect(jobs, name, 600_000);

      // an image with a bad magic is loaded and checked again by every job
      // naming it, and runs once the magic is mended
      bad_magic = random_job(env, 1, 200, 400);
      bad_magic.place(env.mem, env.alloc, env.monitor);
      env.mem.write32(bad_magic.bin_address, 32'h424C_5349);
      bad_magic.expect_job(JOB_BAD_DESC, ERR_BIN_FORMAT, CLASS_TOPOLOGY);
      again = same_image_job(env, bad_magic, 1, 100, 200);
      again.expect_job(JOB_BAD_DESC, ERR_BIN_FORMAT, CLASS_TOPOLOGY);
      topology_bytes = env.monitor.read_bytes[5];
      env.submit('{bad_magic, again});
      env.collect('{bad_magic, again}, {name, " (bad magic)"}, 400_000);
      env.mem.write32(bad_magic.bin_address, 32'h424C_5348);
      mended = same_image_job(env, bad_magic, 2, 200, 400);
      env.submit('{mended});
      env.collect('{mended}, {name, " (magic mended)"}, 400_000);
      hsl_tb_log::equal(env.monitor.read_bytes[5] - topology_bytes, 3 * bad_magic.bin_size, {
                        name, ": topology bytes, one load per job on the bad image"});
    endtask
  endclass

  // ==========================================================================
  // SCRATCHPAD OVERFLOW
  // ==========================================================================

  // A bridge whose wavefront outgrows its region, and one past 2,048 bases,
  // with further tiles on the same rows running normally.
  class top_spad_overflow extends hsl_tb_test;
    function new();
      super.new("top_spad_overflow");
      watchdog_cycles = 2_000_000;
    endfunction

    // A line whose first and last vertices the read matches, with random bases
    // in the read where the middle vertices are.
    function hsl_tb_job gap_job(hsl_tb_env env, int middle_vertices, int middle_length, int gap);
      hsl_bin_graph graph = line_graph(env.random, middle_vertices + 2, 200);
      int last = middle_vertices + 1;
      hsl_tb_job job;
      hsl_tile tile = new();
      for (int v = 1; v < last; v++) begin
        graph.vertices[v].bases.delete();
        for (int n = 0; n < middle_length; n++) graph.vertices[v].bases.push_back(env.random.base());
      end
      job = env.new_job(env.default_params(), graph);
      foreach (graph.vertices[0].bases[n]) tile.query.push_back(graph.vertices[0].bases[n]);
      for (int n = 0; n < gap; n++) tile.query.push_back(env.random.base());
      foreach (graph.vertices[last].bases[n]) tile.query.push_back(graph.vertices[last].bases[n]);
      for (int r = 20; r <= 200; r += 20) tile.add_anchor(0, r, r, 20);
      for (int r = 20; r <= 200; r += 20) tile.add_anchor(last, r, 200 + gap + r, 20);
      tile.read_id = 32'h5BAD_0000 + gap;
      job.add_tile(tile);
      return job;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      // random bases on both sides outgrow 128 words long before 2,048 bases
      jobs.push_back(gap_job(env, 1, 300, 300));
      jobs.push_back(gap_job(env, 3, 700, 2100));
      jobs.push_back(random_job(env, 4, 300, 800));
      env.setup(2'b00);
      foreach (jobs[n])
      foreach (jobs[n].tiles[t]) begin
        hsl_model  model = new(jobs[n].params, jobs[n].graph);
        hsl_record rec = model.map_tile(jobs[n].tiles[t]);
        $display("%s: job %0d tile %0d, model flags %b, %0d items", name, n, t, rec.flags,
                 rec.item_count);
        if (n < 2)
          hsl_tb_log::check(rec.flags[FLAG_OVERFLOW], $sformatf(
                            "%s: job %0d does not overflow in the model", name, n));
      end
      env.submit(jobs);
      env.collect(jobs, name, 1_800_000);
    endtask
  endclass

  // ==========================================================================
  // RESET
  // ==========================================================================

  // Reset in each phase of a job, then a register access and a memory response
  // in the first cycle the block takes them, then a clean job.
  class top_reset_phases extends hsl_tb_test;
    function new();
      super.new("top_reset_phases");
      watchdog_cycles = 4_000_000;
    endfunction

    // Reset released between edges; checks the ports through edge 3.
    task reset_and_probe(hsl_tb_env env, string where);
      env.ctrl.rst_n <= 1'b0;
      env.regs.drive_idle();
      env.wait_cycles(env.random.range(1, 6));
      #0.2;
      env.ctrl.rst_n <= 1'b1;
      @(posedge env.ctrl.clk);  // edge 1
      @(posedge env.ctrl.clk);  // edge 2
      hsl_tb_log::check(
          {env.axi.arvalid, env.axi.awvalid, env.axi.wvalid, env.axil.arready,
           env.axil.awready, env.axil.irq} === '0, {where, ": output high at edge 2"});
      env.axil.arvalid <= 1'b1;
      env.axil.araddr  <= REG_CQ_TAIL;
      env.axil.rready  <= 1'b1;
      @(posedge env.ctrl.clk);  // edge 3
      hsl_tb_log::check(env.axil.arready === 1'b1, {where, ": read not accepted at edge 3"});
      while (env.axil.arready !== 1'b1) @(posedge env.ctrl.clk);
      env.axil.arvalid <= 1'b0;
      while (env.axil.rvalid !== 1'b1) @(posedge env.ctrl.clk);
      hsl_tb_log::equal(env.axil.rdata, 0, {where, ": CQ_TAIL right after reset"});
      env.axil.rready <= 1'b0;
      @(posedge env.ctrl.clk);
    endtask

    task body(hsl_tb_env env);
      bit seen;
      env.check_traffic = 0;
      env.setup(2'b01);
      for (int phase = PHASE_LOAD; phase <= PHASE_COMPLETION; phase++) begin
        hsl_tb_job running = random_job(env, 2, 200, 400);
        hsl_tb_job after = random_job(env, 1, 100, 300);
        string where = $sformatf("%s (%s)", name, phase_name(phase));
        env.slave.min_latency = 1;
        env.slave.max_latency = 40;
        env.slave.ready_percent = 70;
        env.slave.valid_percent = 80;
        env.submit('{running});
        wait_phase(env, running, phase_e'(phase), 150_000, seen);
        $display("%s: phase seen %0d at cycle %0d", where, seen, env.ctrl.cycle);
        hsl_tb_log::check(seen, {where, ": phase not seen before the time-out"});
        reset_and_probe(env, where);

        // memory answers as fast as the model allows
        env.slave.fixed_latency(1);
        env.slave.ready_percent = 100;
        env.slave.valid_percent = 100;
        env.setup(2'b01);
        env.submit('{after});
        env.collect('{after}, where, 400_000);
      end
    endtask
  endclass

  // ==========================================================================
  // MEASUREMENTS AND VOLUME
  // ==========================================================================

  // Bytes on the memory port against equation 5 for one job of beta long reads on
  // one bin, with the bytes of every request class set beside the term they belong to.
  // With drawn knobs, K_gc, k and the split stay as drawn, so the tiles end on IR
  // overflow, and only the records are checked.
  class perf_traffic extends hsl_tb_test;
    int beta;
    int read_length;
    bit drawn_knobs;

    function new(int beta, int read_length, bit drawn_knobs = 0);
      super.new("perf_traffic");
      this.beta = beta;
      this.read_length = read_length;
      this.drawn_knobs = drawn_knobs;
      watchdog_cycles = 40 * longint'(beta) * read_length + 1_000_000;
    endfunction

    task measure(hsl_tb_env env, int beta, int read_length, ref hsl_tb_job jobs[$]);
      hsl_tb_bin_knobs knobs = new();
      hsl_tb_job_knobs job_knobs = new();
      hsl_job_params params = env.default_params();
      hsl_tb_job job;
      hsl_tile tiles[$];
      hsl_record records[$];
      hsl_traffic traffic;
      longint earlier[10];
      longint moved[10];
      longint measured = 0;
      longint bases = 0;
      longint anchors = 0;
      longint start_cycle;
      real excess;
      real excess_query;
      string where = $sformatf("%s beta %0d", name, beta);
      if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
      if (!job_knobs.randomize()) hsl_tb_log::fail("job knobs do not solve");
      job_knobs.apply(params);

      // Few graph-chaining predecessors and paths per search, so that the path
      // records of a long read fit the IR half, which the split makes large.
      if (!drawn_knobs) begin
        if (params.kgc > 2) params.kgc = 2;
        if (params.k > 2) params.k = 2;
      end
      job = reads_job(env, params, long_bin(env, knobs, read_length), beta, read_length,
                      read_length);
      if (!drawn_knobs) set_split(job, 1, 12, 1, 2);

      // the equation from the workload and the model, independent of the design
      foreach (job.tiles[t]) begin
        hsl_model model = new(job.params, job.graph);
        hsl_record record = model.map_tile(job.tiles[t]);
        int units = int'(record.bytes() / 32);
        hsl_tb_log::check(record.path.size() > 0 && record.cigar.size() > 0, $sformatf(
                          "%s: the model maps read %0d to a path and CIGAR", where, t));
        tiles.push_back(job.tiles[t]);
        records.push_back(record);
        job.record_capacity.push_back(units + units / 4 + 8);
        bases += job.tiles[t].query.size();
        anchors += job.tiles[t].anchors.size();
      end
      traffic = hsl_model::traffic(tiles, records, job.graph.image_bytes());
      jobs.push_back(job);
      for (int n = 0; n < 10; n++) earlier[n] = env.monitor.total(n);
      start_cycle = env.ctrl.cycle;
      env.submit('{job});
      env.collect('{job}, where, 40 * longint'(beta) * read_length + 1_000_000);
      for (int n = 0; n < 10; n++) begin
        moved[n] = env.monitor.total(n) - earlier[n];
        measured += moved[n];
      end

      excess = traffic.excess(measured);
      excess_query = traffic.excess_with_query(measured);

      $display("%s: %0d reads of %0d bases (%0d query bases), %0d anchors (one per %0.1f bases)",
               where, beta, read_length, bases, anchors, real'(bases) / real'(anchors));
      $display("%s: bin of %0d vertices and %0d bubbles, image %0d B, %0d cycles", where,
               job.graph.vertices.size(), knobs.bubbles, job.graph.image_bytes(),
               env.ctrl.cycle - start_cycle);
      $display("%s: N_a S_a %0d B, class ANCHOR %0d B", where, traffic.anchor_bytes, moved[3]);
      $display("%s: alpha N_p S_tau %0d B, class TOPOLOGY %0d B", where, traffic.topology_bytes,
               moved[5]);
      $display("%s: N_g S_o %0d B, class RECORD %0d B", where, traffic.record_bytes, moved[6]);
      $display("%s: D_eq %0d B, these three classes %0d B", where, traffic.equation(), moved[3]
               + moved[5] + moved[6]);
      $display("%s: Q %0d B outside equation 5, class QUERY %0d B", where, traffic.query_bytes,
               moved[4]);
      $display("%s: outside equation 5, class JOB_DESC %0d B, TILE_DESC %0d B, COMPLETION %0d B",
               where, moved[1], moved[2], moved[7]);
      $display("%s: outside every class %0d B, classes CHECK and COMPUTE %0d B", where, moved[0],
               moved[8] + moved[9]);
      $display("%s: M %0d B, D_eq %0d B, D_eq + Q %0d B", where, measured, traffic.equation(),
               traffic.equation() + traffic.query_bytes);
      $display("%s: excess %0.2f%% against equation 5 as written, %0.2f%% with the query counted",
               where, 100.0 * excess, 100.0 * excess_query);
      if (drawn_knobs) return;
      hsl_tb_log::target(excess <= 0.05 && excess >= -0.05, "traffic_bytes", $sformatf(
                         "%s: measured bytes %0.2f%% from equation 5, target 5%%", where,
                         100.0 * excess));
    endtask

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      env.slave.min_latency = 1;
      env.slave.max_latency = 20;
      env.slave.ready_percent = 90;
      env.slave.valid_percent = 90;
      env.setup(2'b00);
      env.regs.write_ok(REG_PRF_CTRL, 1);
      env.monitor.clear_counts();
      measure(env, beta, read_length, jobs);

      // IR overflow tiles run no alignment, which the counter checks expect
      if (drawn_knobs) return;
      check_all_counters(env, beta, 1, anchors_of(jobs), name);
      check_event_counters(env, name);
    endtask
  endclass

  // Mode switches of the array at the sequencer's issue handshakes, against the
  // 3-cycle switch less the dependency stalls, on tiles with bubbles.
  class perf_mode extends hsl_tb_test;
    function new();
      super.new("perf_mode");
      watchdog_cycles = 2_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      int histogram[int];
      int off_target = 0;
      env.slave.fixed_latency(20);
      env.slave.ready_percent = 100;
      env.slave.valid_percent = 100;
      for (int n = 0; n < 2; n++) jobs.push_back(random_job(env, 3, 300, 600));
      env.setup(2'b00);
      env.regs.write_ok(REG_PRF_CTRL, 1);
      env.submit(jobs);
      env.collect(jobs, name, 1_500_000);
      check_all_counters(env, 6, 2, anchors_of(jobs), name);
      check_event_counters(env, name);
      foreach (hsl_tb_mode_pkg::gaps[n]) begin
        int switch_cycles = hsl_tb_mode_pkg::gaps[n] - hsl_tb_mode_pkg::stalls[n];
        if (histogram.exists(switch_cycles)) histogram[switch_cycles]++;
        else histogram[switch_cycles] = 1;
        if (switch_cycles != 3) begin
          off_target++;
          $display("%s: switch %0d from mode %0d to %0d took %0d cycles with %0d stall cycles",
                   name, n, hsl_tb_mode_pkg::from_mode[n], hsl_tb_mode_pkg::to_mode[n],
                   hsl_tb_mode_pkg::gaps[n], hsl_tb_mode_pkg::stalls[n]);
        end
      end
      foreach (histogram[cycles])
      $display("%s: %0d switches of %0d cycles less stalls", name, histogram[cycles], cycles);
      hsl_tb_log::check(hsl_tb_mode_pkg::gaps.size() >= 4, $sformatf(
                        "%s: only %0d mode switches seen", name, hsl_tb_mode_pkg::gaps.size()));
      hsl_tb_log::equal(off_target, 0, {name, ": switches other than 3 cycles less stalls"});
    endtask
  endclass

  // Random jobs of up to 20 tiles and long reads, with latency, backpressure and
  // error responses, and the counters at the end.
  class top_random_volume extends hsl_tb_test;
    function new();
      super.new("top_random_volume");
      watchdog_cycles = 8_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      int tiles = 0;
      hsl_tb_bin_knobs knobs = new();
      hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
      env.slave.min_latency = 1;
      env.slave.max_latency = 200;
      env.slave.ready_percent = 60;
      env.slave.valid_percent = 70;
      env.setup(2'b00);
      for (int n = 0; n < 4; n++) begin
        hsl_tb_job_knobs job_knobs = new();
        hsl_job_params params = env.default_params();
        hsl_tb_job job;
        if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
        if (!job_knobs.randomize()) hsl_tb_log::fail("job knobs do not solve");
        if (n == 0) knobs.bubbles = 80;
        job_knobs.apply(params);
        job = reads_job(env, params, graph_gen.build(knobs), n == 0 ? 2 : env.random.range(1, 8),
                        n == 0 ? 4000 : 100, n == 0 ? 5000 : 600);
        job.place(env.mem, env.alloc, env.monitor);
        // an error response on one load of some jobs
        if (n % 2 == 1 && job.tiles.size() > 1) begin
          int t = env.random.below(job.tiles.size());
          env.slave.add_error(job.query_address[t], job.query_address[t] + 32, 2'b10, 1, 0);
          job.load_error[t] = 8'h10;
          job.load_error_class[t] = 4;
        end
        jobs.push_back(job);
        tiles += job.tiles.size();
        foreach (job.tiles[t])
        $display("%s: job %0d tile %0d, %0d bases, %0d anchors", name, n, t, job.tiles[t]
                 .query.size(), job.tiles[t].anchors.size());
      end
      env.regs.write_ok(REG_PRF_CTRL, 1);
      env.monitor.clear_counts();
      env.jobs_collected = 0;
      env.submit(jobs);
      env.collect(jobs, name, 7_000_000);
      check_all_counters(env, tiles, jobs.size(), anchors_of(jobs) - failed_anchors(jobs), name);
      check_event_counters(env, name);
    endtask

    static function longint failed_anchors(hsl_tb_job jobs[$]);
      longint total = 0;
      foreach (jobs[j])
      foreach (jobs[j].load_error[t]) total += jobs[j].tiles[t].anchors.size();
      return total;
    endfunction
  endclass
  // Random jobs with an error response on one request of each job: a query,
  // anchor, tile descriptor or record body, or the job's own image.
  class top_random_errors extends hsl_tb_test;
    function new();
      super.new("top_random_errors");
      watchdog_cycles = 4_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      int tiles = 0;
      longint anchors = 0;
      hsl_tb_bin_knobs knobs = new();
      hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
      env.slave.min_latency = 1;
      env.slave.max_latency = 120;
      env.slave.ready_percent = 60;
      env.slave.valid_percent = 70;
      env.setup(2'b00);
      for (int n = 0; n < 5; n++) begin
        hsl_tb_job_knobs job_knobs = new();
        hsl_job_params params = env.default_params();
        hsl_tb_job job;
        int kind = n;
        int t;
        if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
        if (!job_knobs.randomize()) hsl_tb_log::fail("job knobs do not solve");
        job_knobs.apply(params);
        job = reads_job(env, params, graph_gen.build(knobs), env.random.range(2, 8), 100, 500);
        roomy_split(env, job);
        job.place(env.mem, env.alloc, env.monitor);
        t = env.random.below(job.tiles.size());
        case (kind)
          0: begin
            env.slave.add_error(job.query_address[t], job.query_address[t] + 32, 2'b11, 1, 0);
            job.load_error[t] = 8'h11;
            job.load_error_class[t] = 4;
          end
          1: begin
            env.slave.add_error(job.anchor_address[t], job.anchor_address[t] + 32, 2'b10, 1, 0);
            job.load_error[t] = 8'h10;
            job.load_error_class[t] = 3;
          end
          2: begin
            env.slave.add_error(job.tile_table_address + 32 * t,
                                job.tile_table_address + 32 * t + 32, 2'b11, 1, 0);
            job.tile_desc_error[t] = 8'h11;
          end
          3: begin
            hsl_tb_expect expected = env.scoreboard.expect_tile(job, t);
            if (expected.rec != null && expected.rec.bytes() > 64) begin
              env.slave.add_error(job.record_address[t] + 64, job.record_address[t] + 96, 2'b10,
                                  0, 1);
              job.record_error[t] = 8'h12;
            end
          end
          default: begin
            env.slave.add_error(job.bin_address + job.bin_size - 32,
                                job.bin_address + job.bin_size, 2'b10, 1, 0);
            job.expect_job(JOB_BUS_ERROR, 8'h10, CLASS_TOPOLOGY);
          end
        endcase
        $display("%s: job %0d, %0d tiles, error kind %0d on tile %0d", name, n, job.tiles.size(),
                 kind, t);
        jobs.push_back(job);
        if (job.job_status == 0) begin
          tiles += job.tiles.size();
          foreach (job.tiles[m])
          if (!job.load_error.exists(m) && !job.tile_desc_error.exists(m))
            anchors += job.tiles[m].anchors.size();
        end
      end
      env.regs.write_ok(REG_PRF_CTRL, 1);
      env.monitor.clear_counts();
      env.jobs_collected = 0;
      env.submit(jobs);
      env.collect(jobs, name, 3_000_000);
      check_all_counters(env, tiles, jobs.size(), anchors, name);
    endtask
  endclass
endpackage

// End-to-end tests of the mapping block, run by the modules in top_tests.sv.
package hsl_top_tests_pkg;
  import hsl_model_pkg::*;
  import hsl_tb_pkg::*;

  // ==========================================================================
  // SHARED STEPS
  // ==========================================================================

  function automatic hsl_tb_job random_job(hsl_tb_env env, int tiles, int min_read, int max_read);
    hsl_tb_bin_knobs knobs = new();
    hsl_tb_job_knobs job_knobs = new();
    hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
    hsl_tb_read_gen read_gen = new(env.random);
    hsl_job_params params = env.default_params();
    hsl_tb_job job;
    if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
    if (!job_knobs.randomize()) hsl_tb_log::fail("job knobs do not solve");
    job_knobs.apply(params);
    job = env.new_job(params, graph_gen.build(knobs));
    for (int t = 0; t < tiles; t++) begin
      hsl_tb_read read = read_gen.sample(
          job.graph, env.random.range(min_read, max_read), 32'h1000 * job.tag + t
      );
      job.add_tile(read.tile);
    end
    return job;
  endfunction

  function automatic hsl_tb_job case_job(hsl_tb_env env, hsl_tb_case walk_case, int kgc = 4);
    hsl_job_params params = env.default_params();
    hsl_tb_job job;
    params.kgc = kgc;
    job = env.new_job(params, walk_case.graph);
    walk_case.tile.read_id = 32'h5EED_0000 + job.tag;
    job.add_tile(walk_case.tile);
    return job;
  endfunction

  // Path of the record in memory against the haplotype the read was taken from.
  function automatic void check_haplotype(hsl_tb_env env, hsl_tb_job job, int expected[$],
                                          string name);
    hsl_tb_record rec = env.scoreboard.read_record(job.record_address[0], job.record_capacity[0]);
    string got = "";
    string want = "";
    foreach (rec.path[n]) got = {got, $sformatf(" %0d", rec.path[n])};
    foreach (expected[n]) want = {want, $sformatf(" %0d", expected[n])};
    hsl_tb_log::check(got == want, {name, ": record path", got, ", haplotype", want});
  endfunction

  task automatic read_counter(hsl_tb_env env, int index, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.regs.read_ok(12'h100 + 8 * index, low);
    env.regs.read_ok(12'h104 + 8 * index, high);
    value = {high, low};
  endtask

  // Byte counters per request class against the monitor, and the tile and job counts.
  task automatic check_counters(hsl_tb_env env, int tiles, int jobs, string name);
    longint value;
    env.wait_cycles(20);
    for (int n = 1; n <= 7; n++) begin
      read_counter(env, n, value);
      hsl_tb_log::equal(value, env.monitor.total(n), $sformatf(
                        "%s: bytes counted for class %0d", name, n));
    end
    read_counter(env, 46, value);
    hsl_tb_log::equal(value, tiles, {name, ": tiles finished counter"});
    read_counter(env, 47, value);
    hsl_tb_log::equal(value, jobs, {name, ": jobs finished counter"});
  endtask

  // ==========================================================================
  // ROW PLACEMENT
  // ==========================================================================

  // The edit-distance items of one pair, by rank, with the model's pair.
  class hsl_tb_item_group;
    hsl_pair pair;
    hsl_tb_row_pkg::hsl_tb_row_item by_rank[int];
  endclass

  // The model's record of a single-tile job.
  function automatic hsl_record model_of(hsl_tb_job job);
    hsl_model model;
    job.params.max_gap = job.max_gap;
    job.params.ir_banks = job.ir_banks;
    model = new(job.params, job.graph);
    return model.map_tile(job.tiles[0]);
  endfunction

  // Edit-distance items taken from probe entry first on, grouped by item ID (the pair's place
  // in the pair list). Each group must match one of the model's pairs of more than one path
  // by its query gap (from the end of chain a to the start of chain b), every such pair
  // must have a group, every rank must be taken once, and every item must have ended.
  function automatic void edit_groups(hsl_record rec, int first, string name,
                                      output hsl_tb_item_group groups[$]);
    int ids[$];
    int matched[int];
    groups.delete();
    for (int n = first; n < hsl_tb_row_pkg::items.size(); n++) begin
      hsl_tb_row_pkg::hsl_tb_row_item item = hsl_tb_row_pkg::items[n];
      $display(
          "%s: row %0d took %s item ID %0d rank %0d (query %0d+%0d, first row %0d, rows %0d) at %0d, ended at %0d",
          name, item.row, item.edit ? "an edit-distance" : "an alignment", item.id, item.rank,
          item.q_start, item.q_len, item.first_row, item.rows, item.taken, item.ended);
      hsl_tb_log::check(item.ended >= 0, $sformatf(
                        "%s: item taken by row %0d at cycle %0d ended", name, item.row, item.taken));
      if (item.edit && !(item.id inside {ids})) ids.push_back(item.id);
    end
    ids.sort();
    foreach (ids[g]) begin
      hsl_tb_item_group group = new();
      int count = 0;
      for (int n = first; n < hsl_tb_row_pkg::items.size(); n++) begin
        hsl_tb_row_pkg::hsl_tb_row_item item = hsl_tb_row_pkg::items[n];
        if (!item.edit || item.id != ids[g]) continue;
        if (group.pair == null)
          foreach (rec.pairs[p]) begin
            hsl_chain a = rec.chains[rec.pairs[p].a];
            hsl_chain b = rec.chains[rec.pairs[p].b];
            if (rec.pairs[p].paths.size() > 1 && !matched.exists(p) && item.q_start == a.q_end
                && item.q_len == b.q_start - a.q_end) begin
              group.pair = rec.pairs[p];
              matched[p] = 1;
            end
          end
        if (group.pair == null) break;
        count++;
        hsl_tb_log::check(!group.by_rank.exists(item.rank) && item.rank < group.pair.paths.size(),
                          $sformatf("%s: item ID %0d path rank %0d taken once", name, ids[g],
                                    item.rank));
        group.by_rank[item.rank] = item;
      end
      if (group.pair == null) begin
        hsl_tb_log::fail($sformatf("%s: item ID %0d matches no pair of the model", name, ids[g]));
        continue;
      end
      hsl_tb_log::equal(count, group.pair.paths.size(), $sformatf(
                        "%s: edit-distance items of item ID %0d", name, ids[g]));
      groups.push_back(group);
    end
    foreach (rec.pairs[p])
    if (rec.pairs[p].paths.size() > 1)
      hsl_tb_log::check(matched.exists(p), $sformatf(
                        "%s: edit-distance items of the model's pair %0d", name, p));
  endfunction

  // True while a row holds an item taken before the cycle, that cycle included.
  function automatic bit row_held(int row, longint cycle);
    foreach (hsl_tb_row_pkg::items[n]) begin
      hsl_tb_row_pkg::hsl_tb_row_item item = hsl_tb_row_pkg::items[n];
      if (item.row == row && item.taken < cycle && (item.ended < 0 || item.ended >= cycle))
        return 1;
    end
    return 0;
  endfunction

  // Path rank n of a listed bubble is offered to its block row (first_row + n mod rows) mod R,
  // with rows = min(paths, R) and the first row taken modulo R. It runs there, or on another
  // row only when its block row is taken, in which case it goes to the first row that turns
  // idle. A row is idle only when it holds no item and has none placed, so a path that leaves
  // its block must find its block row holding an item or with one placed, for example one
  // still waiting for its feed, in the cycle the path is placed on the other row. With
  // on_block set every path must run on its block row.
  function automatic void check_bubble_rows(hsl_bin_graph graph, hsl_tb_item_group group,
                                            int rows_in_build, string name, bit on_block = 0);
    hsl_bubble bubble = graph.bubbles[group.pair.bubble_index];
    int paths = group.pair.paths.size();
    int block = (paths < rows_in_build) ? paths : rows_in_build;
    int first_row = bubble.first_row % rows_in_build;
    int moved = 0;
    foreach (group.by_rank[rank]) begin
      hsl_tb_row_pkg::hsl_tb_row_item item = group.by_rank[rank];
      int block_row = (first_row + rank % block) % rows_in_build;
      longint placed;
      string where = $sformatf(
          "%s: bubble (%0d, %0d) path rank %0d", name, bubble.entry_vertex, bubble.exit_vertex, rank
      );
      hsl_tb_log::equal(item.first_row, first_row, {where, ": first row of the item"});
      hsl_tb_log::equal(item.rows, block, {where, ": rows of the item"});
      if (item.row == block_row) continue;
      moved++;
      placed = hsl_tb_sched_pkg::placed_at(item.row, item.taken);
      $display("%s: runs on row %0d, placed at cycle %0d, block row %0d", where, item.row, placed,
               block_row);
      hsl_tb_log::check(!on_block && placed >= 0 &&
                        (row_held(block_row, placed) ||
                         hsl_tb_sched_pkg::row_placed(block_row, placed)),
                        $sformatf(
                        "%s: placed on row %0d at cycle %0d while its block row %0d is free",
                        where,
                        item.row,
                        placed,
                        block_row
                        ));
    end
    $display("%s: %0d of %0d paths of bubble (%0d, %0d) ran off their block row", name, moved,
             paths, bubble.entry_vertex, bubble.exit_vertex);
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================

  // One tile through every stage, completion taken on the interrupt.
  class top_smoke extends hsl_tb_test;
    function new();
      super.new("top_smoke");
      watchdog_cycles = 100_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_case line = cases.line();
      hsl_tb_job job = case_job(env, line);
      hsl_tb_completion entries[$];
      bit [31:0] data;
      env.setup(2'b01);
      env.submit('{job});
      env.host.wait_irq(entries, 80_000);
      hsl_tb_log::equal(entries.size(), 1, "completions on the interrupt");
      if (entries.size() > 0) env.scoreboard.check_job(job, entries[0], 1, name);
      env.check_order(job, name);
      env.check_irq_after(env.cq_base, name);
      check_haplotype(env, job, line.expected_path, name);
      env.wait_cycles(2);
      hsl_tb_log::equal(env.axil.irq, 0, "irq one cycle after the W1C");
      env.regs.read_ok(12'h00C, data);
      hsl_tb_log::equal(data[0], 0, "STATUS.BUSY after the job");
      hsl_tb_log::check(env.monitor.unknown_bytes == 0, $sformatf(
                        "%0d bytes moved outside every placed structure", env.monitor.unknown_bytes
                        ));
    endtask
  endclass

  // One job of several tiles on a random bin.
  class top_tiles extends hsl_tb_test;
    function new();
      super.new("top_tiles");
      watchdog_cycles = 600_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job job = random_job(env, 3, 150, 800);
      env.setup(2'b00);
      env.submit('{job});
      env.collect('{job}, name, 500_000);
      check_counters(env, 3, 1, name);
    endtask
  endclass

  // The two bins of the eight-unit partition as two jobs, one read each.
  class top_partition extends hsl_tb_test;
    function new();
      super.new("top_partition");
      watchdog_cycles = 300_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_case partition_bins[2];
      hsl_tb_job jobs[$];
      foreach (partition_bins[n]) begin
        partition_bins[n] = cases.partition(n);
        jobs.push_back(case_job(env, partition_bins[n]));
      end
      env.setup(2'b00);
      env.submit(jobs);
      env.collect(jobs, name, 120_000);
      foreach (jobs[n]) check_haplotype(env, jobs[n], partition_bins[n].expected_path, name);
    endtask
  endclass

  // The three-path bubble and its sequential region, with the read along S1, so that S3 runs
  // longest. The record is checked against the model, and a probe on the array's item
  // handshakes checks the walkthrough: S1, S2 and S3 start on rows 0 to 2, S1 and S2 end
  // before S3, the first sequential item goes to an idle row outside the bubble's block,
  // no sequential item starts on row 2 while it holds S3, and in the small build rows 0
  // and 1 take sequential items while row 2 still works on S3.
  class top_three_path extends hsl_tb_test;
    function new();
      super.new("top_three_path");
      watchdog_cycles = 300_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_case bubble = cases.three_path(1);
      hsl_tb_job job = case_job(env, bubble, 4);
      int first = hsl_tb_row_pkg::items.size();
      int unmatched = hsl_tb_row_pkg::unmatched_ends;
      hsl_tb_item_group groups[$];
      hsl_tb_item_group paths;
      hsl_tb_row_pkg::hsl_tb_row_item s3;
      hsl_tb_row_pkg::hsl_tb_row_item first_sequential;
      int sequential_rows[int];
      env.setup(2'b00);
      env.submit('{job});
      env.collect('{job}, name, 250_000);
      check_haplotype(env, job, bubble.expected_path, name);

      // S1 to S3 on rows 0 to 2
      edit_groups(model_of(job), first, name, groups);
      hsl_tb_log::equal(hsl_tb_row_pkg::unmatched_ends - unmatched, 0, {
                        name, ": item ends without an open item"});
      foreach (groups[g]) if (groups[g].pair.bubble) paths = groups[g];
      if (paths == null || paths.by_rank.size() != 3) begin
        hsl_tb_log::fail({name, ": the edit-distance items of S1, S2 and S3 were not all seen"});
        return;
      end
      check_bubble_rows(job.graph, paths, env.rows, name, 1);

      // sequential fill
      s3 = paths.by_rank[2];
      hsl_tb_log::check(paths.by_rank[0].ended < s3.ended && paths.by_rank[1].ended < s3.ended,
                        $sformatf("%s: S1 and S2 end before S3 (at %0d, %0d and %0d)", name,
                                  paths.by_rank[0].ended, paths.by_rank[1].ended, s3.ended));
      foreach (groups[g]) begin
        if (groups[g].pair.bubble) continue;
        foreach (groups[g].by_rank[rank]) begin
          hsl_tb_row_pkg::hsl_tb_row_item item = groups[g].by_rank[rank];
          if (first_sequential == null || item.taken < first_sequential.taken)
            first_sequential = item;
          if (item.taken > s3.taken && item.taken <= s3.ended) sequential_rows[item.row]++;
        end
      end
      foreach (sequential_rows[row])
        $display("%s: row %0d took %0d sequential items while row 2 held S3", name, row,
                 sequential_rows[row]);
      if (first_sequential == null) begin
        hsl_tb_log::fail({name, ": no sequential item"});
        return;
      end
      hsl_tb_log::check(first_sequential.row >= 3, $sformatf(
                        "%s: first sequential item on row %0d, an idle row outside rows 0 to 2",
                        name, first_sequential.row));
      hsl_tb_log::check(!sequential_rows.exists(2), {
                        name, ": no sequential item starts on row 2 while it holds S3"});

      // Row 3 is the only idle row of the small build when the sequential items arrive, so
      // the others wait until rows 0 and 1 turn idle. The large build has idle rows to spare.
      if (env.rows == 4)
        hsl_tb_log::check(sequential_rows.exists(0) && sequential_rows.exists(1), {
                          name, ": rows 0 and 1 take sequential items while row 2 holds S3"});
    endtask
  endclass

  // Mixed random jobs on different bins with backpressure and random latency.
  class top_random extends hsl_tb_test;
    int jobs_count = 3;

    function new();
      super.new("top_random");
      watchdog_cycles = 1_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      env.slave.min_latency   = 1;
      env.slave.max_latency   = 150;
      env.slave.ready_percent = 50;
      env.slave.valid_percent = 60;
      for (int n = 0; n < jobs_count; n++)
        jobs.push_back(random_job(env, env.random.range(1, 3), 100, 1500));
      env.setup(2'b00);
      env.submit(jobs);
      env.collect(jobs, name, 1_200_000);
    endtask
  endclass

  // Reset in the middle of a job, then a register read in the first cycle
  // the register port may accept it, then a job from a clean start.
  class top_reset extends hsl_tb_test;
    function new();
      super.new("top_reset");
      watchdog_cycles = 600_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job job = random_job(env, 3, 300, 900);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_job after;
      hsl_tb_completion entry;
      int opened = 0;
      bit [31:0] data;

      env.check_traffic = 0;
      env.setup(2'b01);
      env.submit('{job});
      for (int n = 0; n < 20_000 && opened < 20; n++) begin
        env.wait_cycles(1);
        if (env.axi.arvalid === 1'b1 && env.axi.arready === 1'b1) opened++;
      end
      $display("%s: reset after %0d read bursts", name, opened);
      env.wait_cycles(env.random.range(0, 40));

      // reset under traffic, released between edges
      env.ctrl.rst_n <= 1'b0;
      env.regs.drive_idle();
      env.wait_cycles(5);
      #0.2;
      env.ctrl.rst_n <= 1'b1;
      @(posedge env.ctrl.clk);  // edge 1
      hsl_tb_log::check(env.axil.arready !== 1'b1 && env.axil.awready !== 1'b1,
                        "register port ready before the synchronized reset ends (edge 1)");
      hsl_tb_log::check(
          {env.axi.arvalid, env.axi.awvalid, env.axi.wvalid, env.axi.rready,
                         env.axi.bready, env.axil.bvalid, env.axil.rvalid, env.axil.irq} === '0,
          "port output high before the synchronized reset ends (edge 1)");
      @(posedge env.ctrl.clk);  // edge 2, the synchronized reset is released
      hsl_tb_log::check(env.axil.arready !== 1'b1 && env.axil.awready !== 1'b1,
                        "register port ready before the synchronized reset ends (edge 2)");
      hsl_tb_log::check(
          {env.axi.arvalid, env.axi.awvalid, env.axi.wvalid, env.axi.rready,
                         env.axi.bready, env.axil.bvalid, env.axil.rvalid, env.axil.irq} === '0,
          "port output high before the synchronized reset ends (edge 2)");
      env.axil.arvalid <= 1'b1;
      env.axil.araddr  <= 12'h000;
      env.axil.rready  <= 1'b1;
      @(posedge env.ctrl.clk);  // edge 3
      hsl_tb_log::check(env.axil.arready === 1'b1,
                        "read issued after edge 2 not accepted at edge 3");
      while (env.axil.arready !== 1'b1) @(posedge env.ctrl.clk);
      env.axil.arvalid <= 1'b0;
      while (env.axil.rvalid !== 1'b1) @(posedge env.ctrl.clk);
      hsl_tb_log::equal(env.axil.rdata, 32'h4853_4C01, "ID read right after reset");
      env.axil.rready <= 1'b0;
      @(posedge env.ctrl.clk);

      // registers are back at reset values and a job runs from a clean start
      env.regs.expect_reg(12'h008, 0, "CTRL after reset");
      env.regs.expect_reg(12'h030, 0, "SQ_HEAD after reset");
      env.regs.expect_reg(12'h050, 0, "CQ_TAIL after reset");
      env.regs.expect_reg(12'h010, 0, "IRQ_STATUS after reset");
      after = case_job(env, cases.line());
      env.setup(2'b01);
      env.submit('{after});
      env.collect('{after}, name, 200_000);
    endtask
  endclass

  // Error responses on the anchors of one tile and the query of another.
  class top_bus_error extends hsl_tb_test;
    function new();
      super.new("top_bus_error");
      watchdog_cycles = 600_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job job = random_job(env, 4, 150, 600);
      env.setup(2'b00);
      job.place(env.mem, env.alloc, env.monitor);
      env.slave.add_error(job.anchor_address[1], job.anchor_address[1] + 32, 2'b10, 1, 0);
      env.slave.add_error(job.query_address[2], job.query_address[2] + 32, 2'b11, 1, 0);
      job.load_error[1] = 8'h10;
      job.load_error[2] = 8'h11;
      job.load_error_class[1] = 3;
      job.load_error_class[2] = 4;
      env.submit('{job});
      env.collect('{job}, name, 500_000);
    endtask
  endclass

  // Register map: identity, reset values, access types, ring pointers and irq.
  class top_regs extends hsl_tb_test;
    function new();
      super.new("top_regs");
      watchdog_cycles = 600_000;
    endfunction

    // The entry lands in memory before its B response, and CQ_TAIL follows the B.
    task wait_tail(hsl_tb_env env, int expected);
      bit [31:0] data;
      for (int n = 0; n < 200; n++) begin
        env.regs.read_ok(12'h050, data);
        if (data == expected) break;
      end
      env.wait_cycles(2);
    endtask

    task body(hsl_tb_env env);
      bit [1:0] resp;
      bit [31:0] data;
      int build_value = env.rows | ((env.rows == 16 ? 10 : 8) << 8) | (32 << 16);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_completion entry;

      // identity and reset values
      env.regs.expect_reg(12'h000, 32'h4853_4C01, "ID");
      env.regs.expect_reg(12'h004, build_value, "BUILD");
      env.regs.expect_reg(12'h008, 0, "CTRL");
      env.regs.expect_reg(12'h00C, 0, "STATUS");
      env.regs.expect_reg(12'h010, 0, "IRQ_STATUS");
      env.regs.expect_reg(12'h014, 0, "IRQ_ENABLE");
      env.regs.expect_reg(12'h018, 0, "FATAL");
      env.regs.expect_reg(12'h020, 0, "SQ_BASE_LO");
      env.regs.expect_reg(12'h024, 0, "SQ_BASE_HI");
      env.regs.expect_reg(12'h028, 1, "SQ_SIZE");
      env.regs.expect_reg(12'h02C, 0, "SQ_TAIL");
      env.regs.expect_reg(12'h030, 0, "SQ_HEAD");
      env.regs.expect_reg(12'h040, 0, "CQ_BASE_LO");
      env.regs.expect_reg(12'h044, 0, "CQ_BASE_HI");
      env.regs.expect_reg(12'h048, 1, "CQ_SIZE");
      env.regs.expect_reg(12'h04C, 0, "CQ_HEAD");
      env.regs.expect_reg(12'h050, 0, "CQ_TAIL");
      env.regs.expect_reg(12'h064, 0, "ABORT_STATUS");
      env.regs.expect_reg(12'h070, 0, "PRF_CTRL");

      // access types
      env.regs.write_ok(12'h000, 32'hFFFF_FFFF);
      env.regs.expect_reg(12'h000, 32'h4853_4C01, "ID after a write");
      env.regs.write_ok(12'h004, 32'h0);
      env.regs.expect_reg(12'h004, build_value, "BUILD after a write");
      env.regs.write_ok(12'h020, 32'hFFFF_FFFF);
      env.regs.expect_reg(12'h020, 32'hFFFF_FFC0, "SQ_BASE_LO low bits");
      env.regs.write_ok(12'h040, 32'hFFFF_FFFF);
      env.regs.expect_reg(12'h040, 32'hFFFF_FFE0, "CQ_BASE_LO low bits");
      env.regs.write_ok(12'h014, 32'h0000_0003, 4'b0001);
      env.regs.write_ok(12'h014, 32'h0000_0000, 4'b0010);
      env.regs.expect_reg(12'h014, 3, "IRQ_ENABLE byte strobes");
      env.regs.write_ok(12'h014, 32'h0000_0000, 4'b0000);
      env.regs.expect_reg(12'h014, 3, "IRQ_ENABLE with no strobe");
      env.regs.write_ok(12'h014, 0);
      env.regs.read(12'h0F0, data, resp);
      hsl_tb_log::equal(resp, 0, "unmapped read response");
      hsl_tb_log::equal(data, 0, "unmapped read data");
      env.regs.write(12'h0F0, 32'h1234_5678, 4'hF, resp);
      hsl_tb_log::equal(resp, 0, "unmapped write response");
      env.regs.write_ok(12'h030, 32'h5);
      env.regs.expect_reg(12'h030, 0, "SQ_HEAD after a write");
      env.regs.write_ok(12'h050, 32'h5);
      env.regs.expect_reg(12'h050, 0, "CQ_TAIL after a write");

      // ring pointers over a wrap: four submission and two completion entries
      env.setup(2'b01, 2, 1);
      for (int n = 0; n < 5; n++) begin
        hsl_tb_job job = case_job(env, cases.line());
        bit phase;
        env.submit('{job});
        phase = env.host.phase;
        env.host.poll(entry, 80_000);
        env.scoreboard.check_job(job, entry, phase, name);
        wait_tail(env, (n + 1) % 2);
        env.regs.expect_reg(12'h030, (n + 1) % 4, "SQ_HEAD after a job");
        env.regs.expect_reg(12'h050, (n + 1) % 2, "CQ_TAIL after a job");
        env.regs.expect_reg(12'h02C, (n + 1) % 4, "SQ_TAIL after a job");
        env.regs.expect_reg(12'h04C, (n + 1) % 2, "CQ_HEAD after a job");
        hsl_tb_log::equal(env.axil.irq, 1, "irq with COMPLETION enabled");
        env.regs.expect_reg(12'h010, 1, "IRQ_STATUS.COMPLETION");
        env.regs.write_ok(12'h010, 1);
        env.wait_cycles(2);
        hsl_tb_log::equal(env.axil.irq, 0, "irq after the W1C");
        env.regs.expect_reg(12'h010, 0, "IRQ_STATUS after the W1C");
      end

      // completion with the interrupt masked
      begin
        hsl_tb_job job = case_job(env, cases.line());
        bit phase;
        env.regs.write_ok(12'h014, 0);
        env.submit('{job});
        phase = env.host.phase;
        env.host.poll(entry, 80_000);
        env.scoreboard.check_job(job, entry, phase, name);
        wait_tail(env, 0);
        env.regs.expect_reg(12'h010, 1, "IRQ_STATUS with the interrupt masked");
        hsl_tb_log::equal(env.axil.irq, 0, "irq masked");
        env.regs.write_ok(12'h014, 1);
        env.wait_cycles(2);
        hsl_tb_log::equal(env.axil.irq, 1, "irq after unmasking");
      end
    endtask
  endclass
endpackage

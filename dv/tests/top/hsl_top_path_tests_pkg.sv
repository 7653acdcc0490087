// End-to-end tests of chaining, path finding, bubbles and alignment, and their rates.
package hsl_top_path_tests_pkg;
  import hsl_model_pkg::*;
  import hsl_tb_pkg::*;
  import hsl_top_tests_pkg::*;
  import hsl_top_counter_pkg::*;

  // ==========================================================================
  // SHARED STEPS
  // ==========================================================================

  task automatic run_jobs(hsl_tb_env env, hsl_tb_job jobs[$], string name, longint timeout);
    env.setup(2'b00);
    env.submit(jobs);
    env.collect(jobs, name, timeout);
  endtask

  // The model's record of one tile. The first call per tile also sets the tile's result
  // capacity, so that placing the job does not run the model again.
  function automatic hsl_record model_record(hsl_tb_job job, int t);
    hsl_model  model;
    hsl_record rec;
    job.params.max_gap = job.max_gap;
    job.params.ir_banks = job.ir_banks;
    model = new(job.params, job.graph);
    rec = model.map_tile(job.tiles[t]);
    if (job.record_capacity.size() == t) job.record_capacity.push_back(int'(rec.bytes() / 32) + 8);
    return rec;
  endfunction

  // A job of one tile on a bin built by the caller.
  function automatic hsl_tb_job single_job(hsl_tb_env env, hsl_bin_graph graph, hsl_tile tile,
                                           int k = 4, int kgc = 4);
    hsl_job_params params = env.default_params();
    hsl_tb_job job;
    params.k = k;
    params.kgc = kgc;
    job = env.new_job(params, graph);
    tile.read_id = 32'h5EED_0000 + job.tag;
    job.add_tile(tile);
    return job;
  endfunction

  // Bubble-dense bins: many bubbles of every kind, most of them listed.
  function automatic hsl_bin_graph dense_bin(hsl_tb_env env, int bubbles, int listed_percent);
    hsl_tb_bin_knobs knobs = new();
    hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
    knobs.bubbles = bubbles;
    knobs.snp_weight = 2;
    knobs.indel_weight = 2;
    knobs.empty_weight = 2;
    knobs.nested_weight = 1;
    knobs.allele_weight = 2;
    knobs.listed_percent = listed_percent;
    return graph_gen.build(knobs);
  endfunction

  // Anchors whose best predecessor lies before the window and is not the range maximum
  // (largest f, larger index on a tie), so that a range query would hide it.
  function automatic int hidden_predecessors(hsl_tile tile, hsl_record rec, int rows);
    int window = 12 * rows;
    int hidden = 0;
    int first_of_vertex = 0;
    foreach (rec.anchor_results[i]) begin
      int pred = rec.anchor_results[i].pred;
      int lo;
      int range_best = -1;
      if (i == 0 || tile.anchors[i-1].vertex != tile.anchors[i].vertex) first_of_vertex = i;
      if (pred < 0 || pred >= i - window) continue;
      lo = (first_of_vertex > i - LOOKBACK) ? first_of_vertex : i - LOOKBACK;
      for (int j = lo; j <= i - window - 1; j++)
      if (range_best < 0 || rec.anchor_results[j].f >= rec.anchor_results[range_best].f)
        range_best = j;
      if (range_best != pred) hidden++;
    end
    return hidden;
  endfunction

  // ==========================================================================
  // PATH SEARCH
  // ==========================================================================

  // Random hub tiles. The k paths of every searched pair of the model are compared with
  // the exhaustive enumerator, and the design's record, whose path shows the bridge that
  // the k paths and their ranks decide, with the model.
  class top_kpaths extends hsl_tb_test;
    int jobs_count = 5;
    int tiles_per_job = 3;

    function new();
      super.new("top_kpaths");
      watchdog_cycles = 1_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      int pairs = 0;
      int compared = 0;
      int several = 0;
      int by_rank = 0;
      int by_threshold = 0;
      env.slave.min_latency = 1;
      env.slave.max_latency = 60;
      for (int n = 0; n < jobs_count; n++) begin
        hsl_tb_hub_gen hub_gen = new(env.random);
        hsl_job_params params = env.default_params();
        hsl_bin_graph graph = hub_gen.build(env.random.range(3, 6), 5, 3);
        hsl_tb_job job;
        params.k = env.random.range(1, 4);
        params.kgc = env.random.range(1, 4);
        params.factor = env.random.range('h10, 'h30);
        params.slack = env.random.range(0, 12);
        job = env.new_job(params, graph);
        for (int t = 0; t < tiles_per_job; t++) begin
          hsl_tile tile = hub_gen.read(graph, 10);
          tile.read_id = 32'h4B00_0000 + 16 * n + t;
          job.add_tile(tile);
        end
        jobs.push_back(job);
      end

      // the model's searches against the enumerator
      foreach (jobs[n]) begin
        hsl_model model = new(jobs[n].params, jobs[n].graph);
        hsl_path_enumerator enumerator = new(jobs[n].graph);
        jobs[n].params.max_gap = jobs[n].max_gap;
        foreach (jobs[n].tiles[t]) begin
          hsl_record rec = model.map_tile(jobs[n].tiles[t]);
          foreach (rec.pairs[p]) begin
            hsl_pair pair = rec.pairs[p];
            hsl_chain a = rec.chains[pair.a];
            hsl_chain b = rec.chains[pair.b];
            hsl_path expected[$];
            hsl_path unlimited[$];
            pairs++;
            if (pair.bubble || pair.truncated) continue;
            enumerator.enumerate(a.vertex, a.r_end, b.vertex, b.r_start, model.threshold(pair.dq),
                                 jobs[n].params.k, expected);
            hsl_tb_log::equal(
                pair.paths.size(), expected.size(), $sformatf(
                "%s job %0d tile %0d pair %0d-%0d: path count", name, n, t, pair.a, pair.b));
            foreach (expected[r]) begin
              if (r >= pair.paths.size()) break;
              hsl_tb_log::check(
                  pair.paths[r].vertices == expected[r].vertices
                                && pair.paths[r].distance == expected[r].distance,
                  $sformatf(
                  "%s job %0d tile %0d pair %0d-%0d: rank %0d differs from the enumerator",
                  name,
                  n,
                  t,
                  pair.a,
                  pair.b,
                  r
                  ));
              compared++;
            end
            enumerator.enumerate(a.vertex, a.r_end, b.vertex, b.r_start, DIST_MAX, jobs[n].params.k,
                                 unlimited);
            if (unlimited.size() > expected.size()) by_threshold++;
            if (pair.paths.size() > 1) several++;
            if (pair.paths.size() > 1)
              foreach (pair.paths[r])
              if (r != pair.bridge && pair.edit[r] == pair.edit[pair.bridge]
                    && pair.paths[r].distance == pair.paths[pair.bridge].distance) begin
                by_rank++;
                break;
              end
          end
        end
      end
      $display(
          "%s: %0d pairs, %0d paths compared with the enumerator, %0d pairs of several paths, %0d bridges chosen by rank, %0d pairs cut by the threshold",
          name, pairs, compared, several, by_rank, by_threshold);
      hsl_tb_log::check(several > 0 && by_rank > 0, {
                        name, ": no pair where the order of the k paths decides the bridge"});

      run_jobs(env, jobs, name, 1_200_000);
    endtask
  endclass

  // Two fans of 200 vertices fill the heap in the middle of a search.
  class top_heap_overflow extends hsl_tb_test;
    function new();
      super.new("top_heap_overflow");
      watchdog_cycles = 1_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_case fan = cases.heap_fan(200, 10);
      hsl_tb_job job = single_job(env, fan.graph, fan.tile, 4, 2);
      hsl_record rec;
      hsl_model model;
      hsl_search_result search;
      rec = model_record(job, 0);
      model = new(job.params, job.graph);
      search = model.shortest_k(
          0,
          rec.chains[0].r_end,
          fan.graph.vertices.size() - 2,
          rec.chains[1].r_start,
          model.threshold(
              rec.pairs[0].dq)
      );
      $display("%s: heap held at most %0d entries, %0d pops, %0d paths", name, search.heap_max,
               search.pops, search.paths.size());
      hsl_tb_log::check(search.truncated && search.heap_max == HEAP_DEPTH, {
                        name, ": the first search does not fill the heap"});
      hsl_tb_log::check(search.paths.size() == job.params.k, {
                        name, ": the first search does not go on to k paths"});
      hsl_tb_log::check(rec.flags[FLAG_PATH_TRUNCATED], {name, ": model record not PATH_TRUNCATED"
                        });
      run_jobs(env, '{job}, name, 1_200_000);
      check_haplotype(env, job, fan.expected_path, name);
      check_heap_counters(env, name);
    endtask
  endclass

  // ==========================================================================
  // BUBBLES
  // ==========================================================================

  // A listed bubble of 24 alleles, more than the rows of either build, read along allele 20.
  class top_bubble_wide extends hsl_tb_test;
    function new();
      super.new("top_bubble_wide");
      watchdog_cycles = 600_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_job jobs[$];
      hsl_tb_case wide[2];
      foreach (wide[n]) begin
        int lengths[$];
        repeat (24) lengths.push_back(env.random.range(15, 40));
        wide[n] = cases.listed_bubble(lengths, 20, (n == 0) ? 0 : env.rows / 2);
        jobs.push_back(single_job(env, wide[n].graph, wide[n].tile));
      end
      run_jobs(env, jobs, name, 500_000);
      foreach (jobs[n]) check_haplotype(env, jobs[n], wide[n].expected_path, name);
    endtask
  endclass

  // Seventeen listed alleles with k = 4, read along the tenth shortest.
  class top_bubble_k extends hsl_tb_test;
    function new();
      super.new("top_bubble_k");
      watchdog_cycles = 600_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_case bubble;
      hsl_tb_job job;
      int lengths[$];
      int carried = -1;
      for (int n = 0; n < 17; n++) lengths.push_back(4 + 2 * n);
      for (int n = lengths.size() - 1; n > 0; n--) begin
        int m = env.random.below(n + 1);
        int keep = lengths[n];
        lengths[n] = lengths[m];
        lengths[m] = keep;
      end
      foreach (lengths[n]) if (lengths[n] == 4 + 2 * 9) carried = n;
      bubble = cases.listed_bubble(lengths, carried, 0);
      job = single_job(env, bubble.graph, bubble.tile, 4);
      run_jobs(env, '{job}, name, 500_000);
      check_haplotype(env, job, bubble.expected_path, name);
    endtask
  endclass

  // A zero-length allele taken by the read, listed and searched, with the bridge item
  // empty and with a base on each side, and the other allele for contrast.
  class top_zero_allele extends hsl_tb_test;
    function new();
      super.new("top_zero_allele");
      watchdog_cycles = 600_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_case bubbles[$];
      hsl_tb_job jobs[$];
      bubbles.push_back(cases.listed_bubble('{12, 0}, 1, 0));
      bubbles.push_back(cases.listed_bubble('{12, 0}, 1, 0, 1));
      bubbles.push_back(cases.listed_bubble('{12, 0}, 0, 0, 1));
      bubbles.push_back(cases.listed_bubble('{0, 12}, 0, 0, 1));
      bubbles[3].graph.bubbles.delete();
      foreach (bubbles[n]) jobs.push_back(single_job(env, bubbles[n].graph, bubbles[n].tile));
      run_jobs(env, jobs, name, 500_000);
      foreach (jobs[n]) check_haplotype(env, jobs[n], bubbles[n].expected_path, name);
    endtask
  endclass

  // One small-build bank per IR half (128 words below the middle, 128 above). A bubble of
  // 26 alleles of 14 vertices needs 130 words of path records and one of 25 needs 125. A
  // line of 20 chains with G = 0 needs 5 link, 20 chain and 112 pair words at K_gc 7, and
  // 99 at K_gc 6. The tiles that do not fit must end with a header-only IR_OVERFLOW record.
  class top_ir_overflow extends hsl_tb_test;
    function new();
      super.new("top_ir_overflow");
      watchdog_cycles = 1_000_000;
    endfunction

    function hsl_tb_job split_job(hsl_tb_env env, hsl_bin_graph graph, hsl_tile tile, int kgc);
      hsl_tb_job job = single_job(env, graph, tile, 4, kgc);
      job.anchor_banks = 4;
      job.ir_banks = 1;
      job.seq_banks = 2;
      job.topo_banks = 9;
      return job;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_job jobs[$];
      bit expected[$];
      for (int alleles = 25; alleles <= 26; alleles++) begin
        hsl_bin_graph graph = new();
        hsl_tile tile = new();
        hsl_bubble bubble;
        int exit_vertex = 1 + 14 * alleles;
        cases.add_vertices(graph, '{60});
        for (int n = 0; n < 14 * alleles; n++) void'(graph.add_vertex('{0}));
        cases.add_vertices(graph, '{60});
        bubble = graph.add_bubble(0, exit_vertex, 0);
        for (int a = 0; a < alleles; a++) begin
          int interior[$];
          for (int n = 0; n < 14; n++) interior.push_back(1 + 14 * a + n);
          graph.add_edge(0, interior[0]);
          for (int n = 0; n + 1 < 14; n++) graph.add_edge(interior[n], interior[n+1]);
          graph.add_edge(interior[13], exit_vertex);
          bubble.add_path(interior);
        end
        tile.query = graph.vertices[0].bases;
        repeat (14) tile.query.push_back(0);
        foreach (graph.vertices[exit_vertex].bases[n])
        tile.query.push_back(graph.vertices[exit_vertex].bases[n]);
        tile.add_anchor(0, 60, 60, 60);
        tile.add_anchor(exit_vertex, 60, 134, 60);
        jobs.push_back(split_job(env, graph, tile, 4));
        expected.push_back(alleles > 25);
      end
      for (int kgc = 6; kgc <= 7; kgc++) begin
        hsl_bin_graph graph = new();
        hsl_tile tile = new();
        hsl_tb_job job;
        for (int v = 0; v < 20; v++) begin
          cases.add_vertices(graph, '{30});
          if (v > 0) graph.add_edge(v - 1, v);
          foreach (graph.vertices[v].bases[n]) tile.query.push_back(graph.vertices[v].bases[n]);
          tile.add_anchor(v, 30, 30 * v + 30, 30);
        end
        job = split_job(env, graph, tile, kgc);
        job.max_gap = 0;
        jobs.push_back(job);
        expected.push_back(kgc > 6);
      end
      foreach (jobs[n]) begin
        hsl_record rec = model_record(jobs[n], 0);
        hsl_tb_log::equal(rec.ir_overflow, expected[n], $sformatf(
                          "%s: model IR_OVERFLOW of job %0d", name, n));
      end
      run_jobs(env, jobs, name, 800_000);
    endtask
  endclass

  // ==========================================================================
  // ALIGNMENT ITEMS
  // ==========================================================================

  // A 1,000-base read on one vertex with 30 substitutions, chained anchor to anchor, so
  // that the alignment is a list of short stretches and nothing overflows.
  class top_item_stretches extends hsl_tb_test;
    function new();
      super.new("top_item_stretches");
      watchdog_cycles = 1_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_bin_graph graph = new();
      hsl_tb_job job;
      hsl_tile tile;
      hsl_record rec;
      bit substituted[int];
      bit anchored[int];
      cases.add_vertices(graph, '{1000});
      for (int n = 0; n < 30; n++) substituted[20+32*n+env.random.range(0, 10)] = 1;
      anchored[0] = 1;
      tile = cases.read_along(graph, '{0}, substituted, 8, 200, anchored);
      job = single_job(env, graph, tile);
      rec = model_record(job, 0);
      $display("%s: %0d anchors, %0d items, penalty %0d", name, tile.anchors.size(),
               rec.item_count, rec.penalty);
      hsl_tb_log::check(rec.chain_count == 1 && rec.item_count == tile.anchors.size(), {
                        name, ": the model does not chain every anchor"});
      hsl_tb_log::check(!rec.flags[FLAG_OVERFLOW], {name, ": the model overflows an item"});
      hsl_tb_log::equal(rec.penalty, 30 * job.params.x, {name, ": model penalty"});
      run_jobs(env, '{job}, name, 800_000);
    endtask
  endclass

  // A 10 kb read whose items fill every row's ring several times over while traceback
  // frees words behind them. Backbone vertices of 900 bases with listed SNP bubbles keep
  // the chain and pair tables well inside the IR half.
  class top_many_items extends hsl_tb_test;
    function new();
      super.new("top_many_items");
      watchdog_cycles = 6_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_tb_cases cases = new(env.random);
      hsl_bin_graph graph = new();
      hsl_tb_read read;
      hsl_tb_job job;
      hsl_record rec;
      longint words = 0;
      real wraps;
      cases.add_vertices(graph, '{900});
      for (int n = 1; n < 12; n++) begin
        int entry = graph.vertices.size() - 1;
        hsl_bubble bubble;
        cases.add_vertices(graph, '{1, 1, 900});
        graph.vertices[entry+2].bases[0] = byte'((graph.vertices[entry+1].bases[0] + 1) % 4);
        cases.add_edges(
            graph,
            '{entry, entry + 1, entry, entry + 2, entry + 1, entry + 3, entry + 2, entry + 3});
        bubble = graph.add_bubble(entry, entry + 3, env.random.below(env.rows));
        bubble.add_path('{entry + 1});
        bubble.add_path('{entry + 2});
      end
      read_gen.substitution_per_mille = 30;
      read_gen.insertion_per_mille = 8;
      read_gen.deletion_per_mille = 8;
      read = read_gen.sample(graph, 10_000, 32'h4D49_0000);
      job = single_job(env, graph, read.tile, 4, 2);
      rec = model_record(job, 0);
      foreach (rec.items[n]) begin
        longint region[5];
        hsl_model model = new(job.params, job.graph);
        if (rec.items[n].overflow) continue;
        model.wavefront_words(rec.items[n].penalty, region);
        words += region[0];
      end
      wraps = real'(words) / real'(REGION_WORDS * env.rows);
      $display(
          "%s: %0d query bases, %0d anchors, %0d chains, %0d items, %0d M words, %0.1f ring turns per row",
          name, read.tile.query.size(), read.tile.anchors.size(), rec.chains.size(),
          rec.item_count, words, wraps);
      hsl_tb_log::check(wraps >= 3.0, {name, ": the items do not turn every ring three times"});
      run_jobs(env, '{job}, name, 5_000_000);
    endtask
  endclass

  // ==========================================================================
  // CHAINING
  // ==========================================================================

  // A read of many copies of a 30-base unit against a vertex of fewer copies. Every
  // anchor's best predecessor is one row of copies back, beyond the window, and the
  // range maximum is an invalid anchor further along the query. Then random tiles on
  // bins of tandem repeats with every k-mer hit.
  class top_rmq_hidden extends hsl_tb_test;
    function new();
      super.new("top_rmq_hidden");
      watchdog_cycles = 4_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_repeat_gen repeat_gen = new(env.random);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_tb_job jobs[$];
      hsl_bin_graph graph = new();
      hsl_tile tile = new();
      byte unsigned unit[$];
      int read_copies = (env.rows == 16) ? 210 : 60;
      int vertex_copies = (env.rows == 16) ? 19 : 30;
      hsl_tb_job job;
      hsl_record rec;
      int hidden;

      // directed repeat
      repeat_gen.unit_bases(30, unit);
      void'(repeat_gen.repeat_vertex(graph, unit, vertex_copies));
      repeat (read_copies) foreach (unit[n]) tile.query.push_back(unit[n]);
      for (int a = 0; a < vertex_copies; a++)
        for (int b = 0; b < read_copies; b++) tile.add_anchor(0, 30 * a + 30, 30 * b + 30, 30);
      job = single_job(env, graph, tile);
      job.params.rho_c = 8;
      job.params.rho_p = 8;
      rec = model_record(job, 0);
      hidden = hidden_predecessors(tile, rec, env.rows);
      $display("%s: repeat of %0d anchors, score %0d, %0d predecessors a range maximum would hide",
               name, tile.anchors.size(), rec.score, hidden);
      hsl_tb_log::check(hidden > 0, {name, ": no predecessor would be hidden"});
      jobs.push_back(job);

      // random repeat-rich tiles
      graph = repeat_gen.build(12);
      job = env.new_job(env.default_params(), graph);
      read_gen.kmer = 15;
      for (int t = 0; t < 3; t++) begin
        hsl_tb_read read = read_gen.sample(graph, env.random.range(600, 1500), 32'h5250_0000 + t);
        repeat_gen.add_repeat_hits(graph, read.tile, read_gen.kmer, 1500);
        job.add_tile(read.tile);
      end
      hidden = 0;
      foreach (job.tiles[t])
        hidden += hidden_predecessors(job.tiles[t], model_record(job, t), env.rows);
      $display("%s: random repeat tiles, %0d predecessors a range maximum would hide", name,
               hidden);
      jobs.push_back(job);

      run_jobs(env, jobs, name, 3_500_000);
    endtask
  endclass

  // ==========================================================================
  // RATES
  // ==========================================================================

  // Runs one job alone between a counter clear and the counter reads.
  task automatic run_measured(hsl_tb_env env, hsl_tb_job job, string name, longint timeout);
    env.regs.write_ok(12'h070, 32'h1);
    env.submit('{job});
    env.collect('{job}, name, timeout);
    env.wait_cycles(20);
  endtask

  // Chaining rate on 2,000-anchor tiles with a 120-cycle memory, per tile from the anchors
  // chained and the chaining cycles. The chaining cycles also hold the graph chaining pass,
  // so the figure is a lower bound of the rate from first to last issue. Generator tiles
  // and a tandem-repeat tile are held to the same target.
  class perf_lc extends hsl_tb_test;
    localparam int ANCHORS = 2000;
    localparam real TARGET = 0.9;
    int tiles_count = 3;

    function new();
      super.new("perf_lc");
      watchdog_cycles = 8_000_000;
    endfunction

    // Keeps exactly ANCHORS anchors, the first ones in query order.
    function void trim(hsl_tile tile);
      hsl_anchor kept[$];
      longint cut;
      longint ends[$];
      foreach (tile.anchors[n]) ends.push_back(tile.anchors[n].q_end);
      ends.sort();
      cut = ends[ANCHORS-1];
      foreach (tile.anchors[n])
      if (tile.anchors[n].q_end <= cut && kept.size() < ANCHORS) kept.push_back(tile.anchors[n]);
      tile.anchors = kept;
    endfunction

    function hsl_tb_job lc_job(hsl_tb_env env, hsl_bin_graph graph, hsl_tile tile);
      hsl_tb_job job = single_job(env, graph, tile, 1, 1);
      job.params.rho_c = 0;
      job.params.rho_p = 0;
      if (env.rows == 4) begin
        job.anchor_banks = 4;
        job.ir_banks = 8;
        job.seq_banks = 1;
        job.topo_banks = 3;
      end
      return job;
    endfunction

    task measure(hsl_tb_env env, hsl_tb_job job, string label, output real rate);
      longint anchors;
      longint cycles;
      run_measured(env, job, name, 7_000_000);
      read_counter(env, 36, anchors);
      read_counter(env, 37, cycles);
      hsl_tb_log::equal(anchors, job.tiles[0].anchors.size(), {name, " ", label, ": anchors chained"
                        });
      rate = (cycles > 0) ? real'(anchors) / real'(cycles) : 0.0;
      $display("%s: %s, %0d anchors in %0d chaining cycles, %0.3f anchors per cycle", name, label,
               anchors, cycles, rate);
    endtask

    task body(hsl_tb_env env);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_tb_repeat_gen repeat_gen = new(env.random);
      real worst = 1.0;
      real rate;
      env.slave.fixed_latency(120);
      env.slave.ready_percent = 100;
      env.slave.valid_percent = 100;
      env.setup(2'b00);
      read_gen.kmer   = 12;
      read_gen.stride = 2;
      for (int t = 0; t < tiles_count; t++) begin
        hsl_bin_graph graph = dense_bin(env, 130, 30);
        hsl_tb_read read = read_gen.sample(graph, 7_000, 32'h4C43_0000 + t);
        hsl_tb_job job;
        if (read.tile.anchors.size() < ANCHORS) begin
          hsl_tb_log::fail($sformatf(
                           "%s: tile %0d has only %0d anchors", name, t, read.tile.anchors.size()));
          continue;
        end
        trim(read.tile);
        job = lc_job(env, graph, read.tile);
        void'(model_record(job, 0));
        measure(env, job, $sformatf("generator tile %0d", t), rate);
        if (rate < worst) worst = rate;
      end
      hsl_tb_log::check(worst >= TARGET, $sformatf(
                        "%s: %0.3f anchors per cycle on the slowest generator tile, target %0.1f",
                        name,
                        worst,
                        TARGET
                        ));

      // tandem repeat on one long vertex, reported beside the target
      begin
        hsl_bin_graph graph = new();
        hsl_tile tile = new();
        byte unsigned unit[$];
        hsl_tb_job job;
        repeat_gen.unit_bases(30, unit);
        void'(repeat_gen.repeat_vertex(graph, unit, 33));
        repeat (61) foreach (unit[n]) tile.query.push_back(unit[n]);
        for (int a = 0; a < 33; a++)
        for (int b = 0; b < 61; b++)
        if (tile.anchors.size() < ANCHORS) tile.add_anchor(0, 30 * a + 30, 30 * b + 30, 30);
        job = lc_job(env, graph, tile);
        void'(model_record(job, 0));
        measure(env, job, "tandem repeat tile", rate);
        hsl_tb_log::check(rate >= TARGET, $sformatf(
                          "%s: %0.3f anchors per cycle on the tandem repeat tile, target %0.1f",
                          name,
                          rate,
                          TARGET
                          ));
      end
      $display("%s: slowest generator tile %0.3f anchors per cycle", name, worst);
      check_event_counters(env, name);
    endtask
  endclass

  // PE-row utilization on bubble-dense tiles, with the path-finder wait and the
  // traceback wait reported beside it. The busy counters cover both modes, so a sampler
  // reads them with the mode cycle counters every few hundred cycles and gives each
  // interval's busy cycles to the mode whose counter advanced, in proportion when both did.
  class perf_rows extends hsl_tb_test;
    localparam real TARGET = 0.75;
    localparam int SAMPLE_CYCLES = 200;
    int tiles_count = 2;
    bit sampling;
    real busy_in[2];  // alignment, edit distance
    longint late;  // busy cycles read in an interval after their mode's cycles

    function new();
      super.new("perf_rows");
      watchdog_cycles = 8_000_000;
    endfunction

    task read_low(hsl_tb_env env, int index, output longint value);
      bit [31:0] low;
      env.regs.read_ok(12'h100 + 8 * index, low);
      value = low;
    endtask

    task sampler(hsl_tb_env env);
      longint last_align = 0;
      longint last_edit = 0;
      longint last_busy = 0;
      int last_mode = 1;
      while (sampling) begin
        longint align_cycles;
        longint edit_cycles;
        longint busy = 0;
        longint steps;
        env.wait_cycles(SAMPLE_CYCLES);
        read_low(env, 38, align_cycles);
        read_low(env, 39, edit_cycles);
        for (int r = 0; r < env.rows; r++) begin
          longint value;
          read_low(env, 16 + r, value);
          busy += value;
        end
        steps = (align_cycles - last_align) + (edit_cycles - last_edit);
        if (steps > 0) begin
          busy_in[0] += real'(busy - last_busy) * real'(align_cycles - last_align) / real'(steps);
          busy_in[1] += real'(busy - last_busy) * real'(edit_cycles - last_edit) / real'(steps);
          last_mode = (align_cycles - last_align >= edit_cycles - last_edit) ? 0 : 1;
        end else begin
          // the busy counters are read after the mode counters, so a mode's last cycles
          // can show up one interval late
          busy_in[last_mode] += real'(busy - last_busy);
          late += busy - last_busy;
        end
        last_align = align_cycles;
        last_edit  = edit_cycles;
        last_busy  = busy;
      end
    endtask

    // Waits for the job's completion entry in memory, without a register access.
    task wait_entry(hsl_tb_env env, longint timeout);
      bit [255:0] entry = env.mem.read_word(env.host.cq_base + 32 * env.host.cq_head);
      for (longint waited = 0; entry[56] != env.host.phase && waited < timeout; waited += 100) begin
        env.wait_cycles(100);
        entry = env.mem.read_word(env.host.cq_base + 32 * env.host.cq_head);
      end
    endtask

    task body(hsl_tb_env env);
      hsl_tb_read_gen read_gen = new(env.random);
      longint busy = 0;
      longint align_cycles;
      longint edit_cycles;
      longint gpf_wait;
      longint spad_wait;
      longint end_wait;
      real utilization;
      real mode_utilization[2];
      hsl_tb_job job;
      hsl_bin_graph graph = dense_bin(env, 40, 100);
      job = single_job(env, graph, read_gen.sample(graph, 4000, 32'h5257_0000).tile, 4, 4);

      // The small build's IR half holds the path records of fewer pairs.
      if (env.rows == 4) begin
        job.params.k = 2;
        job.params.kgc = 2;
        job.anchor_banks = 2;
        job.ir_banks = 10;
        job.seq_banks = 1;
        job.topo_banks = 3;
      end
      for (int t = 1; t < tiles_count; t++)
        job.add_tile(read_gen.sample(graph, 4000, 32'h5257_0000 + t).tile);
      foreach (job.tiles[t]) void'(model_record(job, t));
      env.setup(2'b00);
      env.regs.write_ok(12'h070, 32'h1);
      end_wait = hsl_tb_tbk_pkg::end_wait;
      env.submit('{job});
      sampling = 1;
      fork
        sampler(env);
      join_none
      wait_entry(env, 7_000_000);
      end_wait = hsl_tb_tbk_pkg::end_wait - end_wait;
      sampling = 0;
      env.wait_cycles(2 * SAMPLE_CYCLES + 40 * env.rows);
      env.collect('{job}, name, 100_000);
      env.wait_cycles(20);

      for (int r = 0; r < env.rows; r++) begin
        longint value;
        read_counter(env, 16 + r, value);
        busy += value;
      end
      read_counter(env, 38, align_cycles);
      read_counter(env, 39, edit_cycles);
      read_counter(env, 40, gpf_wait);
      read_counter(env, 41, spad_wait);
      utilization = (align_cycles + edit_cycles > 0) ?
          real'(busy) / real'(env.rows * (align_cycles + edit_cycles)) : 0.0;
      mode_utilization[0] = (align_cycles > 0) ? busy_in[0] / real'(env.rows * align_cycles) : 0.0;
      mode_utilization[1] = (edit_cycles > 0) ? busy_in[1] / real'(env.rows * edit_cycles) : 0.0;
      $display(
          "%s: %0d busy row-cycles over %0d alignment and %0d edit-distance cycles, utilization %0.3f",
          name, busy, align_cycles, edit_cycles, utilization);
      $display(
          "%s: alignment mode %0.3f, edit-distance mode %0.3f (sampled every %0d cycles, %0d busy cycles read one interval late)",
          name, mode_utilization[0], mode_utilization[1], SAMPLE_CYCLES, late);
      $display(
          "%s: %0d cycles waiting for the path finder, traceback wait of %0d row-cycles with an end not taken and %0d cycles with a row waiting for ring words",
          name, gpf_wait, end_wait, spad_wait);
      hsl_tb_log::check(utilization >= TARGET, $sformatf(
                        "%s: utilization %0.3f, target %0.2f", name, utilization, TARGET));
      hsl_tb_log::check(
          mode_utilization[0] >= TARGET, $sformatf(
          "%s: alignment-mode utilization %0.3f, target %0.2f", name, mode_utilization[0], TARGET));
      hsl_tb_log::check(mode_utilization[1] >= TARGET, $sformatf(
                        "%s: edit-distance-mode utilization %0.3f, target %0.2f",
                        name,
                        mode_utilization[1],
                        TARGET
                        ));
      check_event_counters(env, name);
    endtask
  endclass
endpackage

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

  // A listed bubble of 24 alleles, more than the rows of either build, read along allele 20,
  // with the row of every path checked against the bubble's block.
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

      // one job at a time, so that the items of each can be told apart
      env.setup(2'b00);
      foreach (jobs[n]) begin
        int first = hsl_tb_row_pkg::items.size();
        int unmatched = hsl_tb_row_pkg::unmatched_ends;
        string label = $sformatf("%s job %0d", name, n);
        hsl_tb_item_group groups[$];
        int bubbles = 0;
        env.submit('{jobs[n]});
        env.collect('{jobs[n]}, name, 500_000);
        check_haplotype(env, jobs[n], wide[n].expected_path, name);
        edit_groups(model_of(jobs[n]), first, label, groups);
        hsl_tb_log::equal(hsl_tb_row_pkg::unmatched_ends - unmatched, 0, {
                          label, ": item ends without an open item"});
        foreach (groups[g]) begin
          if (!groups[g].pair.bubble) continue;
          bubbles++;
          check_bubble_rows(jobs[n].graph, groups[g], env.rows, label);
        end
        hsl_tb_log::equal(bubbles, 1, {label, ": listed bubbles given edit-distance items"});
      end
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

  // Bridges of 4,095, 4,096 and 5,400 bases between two anchored vertices, each over a line
  // of unanchored vertices, one job each with G = 8,000. Both sides pass 2,048 bases, so each
  // bridge overflows and its CIGAR is one I run of the query gap and one D run of the path,
  // which must consume the whole gap even where it no longer fits the 12-bit item lengths.
  class top_long_bridge extends hsl_tb_test;
    function new();
      super.new("top_long_bridge");
      watchdog_cycles = 1_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_job jobs[$];
      int walks[$][$];
      int interiors[3][$] = '{'{1024, 1024, 1024, 1023}, '{1024, 1024, 1024, 1024},
                              '{900, 900, 900, 900, 900, 900}};
      foreach (interiors[n]) begin
        hsl_bin_graph graph = new();
        int lengths[$] = {60, interiors[n], 60};
        int walk[$];
        bit substituted[int];
        bit anchored[int];
        hsl_tile tile;
        hsl_tb_job job;
        hsl_record rec;
        int gap = 0;
        cases.add_vertices(graph, lengths);
        foreach (lengths[v]) begin
          if (v > 0) cases.add_edges(graph, '{v - 1, v});
          walk.push_back(v);
        end
        foreach (interiors[n][v]) gap += interiors[n][v];
        anchored[0] = 1;
        anchored[lengths.size()-1] = 1;
        tile = cases.read_along(graph, walk, substituted, 10, 60, anchored);
        job = single_job(env, graph, tile);
        job.max_gap = 8000;
        rec = model_record(job, 0);
        $display("%s: bridge of %0d bases, %0d items, %0d CIGAR runs, flags %02h", name, gap,
                 rec.item_count, rec.cigar.size(), rec.flags);
        hsl_tb_log::check(rec.flags[FLAG_OVERFLOW], $sformatf(
                          "%s: the model does not overflow the %0d-base bridge", name, gap));
        jobs.push_back(job);
        walks.push_back(walk);
      end
      run_jobs(env, jobs, name, 1_200_000);
      foreach (jobs[n]) check_haplotype(env, jobs[n], walks[n], name);
    endtask
  endclass

  // A line of listed two-allele bubbles whose query gaps sit on both sides of every class
  // boundary of the edit-distance reader (64, 256 and 1,024 bases), in mixed order along the
  // pair list, so that its passes take the pairs out of list order. The second allele of a
  // bubble differs from the first by one substitution, and the read takes the first and the
  // second in turn, so every bridge depends on its own pair's results.
  class top_gap_classes extends hsl_tb_test;
    function new();
      super.new("top_gap_classes");
      watchdog_cycles = 1_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_bin_graph graph = new();
      int gaps[$] = '{63, 1024, 256, 64, 1023, 255, 5, 300};
      int walk[$];
      bit substituted[int];
      bit anchored[int];
      hsl_tile tile;
      hsl_tb_job job;
      hsl_record rec;
      int multi_path = 0;

      // backbone and bubbles
      cases.add_vertices(graph, '{60});
      anchored[0] = 1;
      walk.push_back(0);
      foreach (gaps[n]) begin
        int entry = graph.vertices.size() - 1;
        int first = entry + 1;
        int second = entry + 2;
        int exit_vertex = entry + 3;
        int position = env.random.below(gaps[n]);
        hsl_bubble bubble;
        cases.add_vertices(graph, '{gaps[n], gaps[n], 60});
        graph.vertices[second].bases = graph.vertices[first].bases;
        graph.vertices[second].bases[position] =
            byte'((graph.vertices[first].bases[position] + 1) % 4);
        cases.add_edges(graph, '{entry, first, entry, second, first, exit_vertex, second,
                                 exit_vertex});
        bubble = graph.add_bubble(entry, exit_vertex, env.random.below(env.rows));
        bubble.add_path('{first});
        bubble.add_path('{second});
        walk.push_back((n % 2 == 0) ? first : second);
        walk.push_back(exit_vertex);
        anchored[exit_vertex] = 1;
      end
      tile = cases.read_along(graph, walk, substituted, 10, 60, anchored);

      // one bubble per pair
      job = single_job(env, graph, tile, 2, 1);
      rec = model_record(job, 0);
      foreach (rec.pairs[p]) begin
        hsl_chain a = rec.chains[rec.pairs[p].a];
        hsl_chain b = rec.chains[rec.pairs[p].b];
        if (rec.pairs[p].paths.size() < 2) continue;
        hsl_tb_log::equal(b.q_start - a.q_end, gaps[multi_path], $sformatf(
                          "%s: query gap of the model's pair %0d", name, p));
        multi_path++;
      end
      hsl_tb_log::equal(multi_path, gaps.size(), {name, ": pairs of two paths in the model"});
      $display("%s: %0d anchors, %0d pairs of two paths, path of %0d vertices", name,
               tile.anchors.size(), multi_path, rec.path.size());
      run_jobs(env, '{job}, name, 1_200_000);
      check_haplotype(env, job, walk, name);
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

  // Chains of 63, 64, 65 and 3 anchors and one of over a hundred on a line of vertices, so
  // that the item walk of ALIGN meets an anchor stack just short of full, exactly full and
  // one over, then a short chain after a long one. One substitution at a block start takes
  // one anchor from its vertex and gives its item a mismatch.
  class top_align_stack extends hsl_tb_test;
    function new();
      super.new("top_align_stack");
      watchdog_cycles = 1_500_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_bin_graph graph = new();
      int lengths[$] = '{520, 520, 512, 24, 1000};
      int expected[$] = '{64, 65, 63, 3, 123};
      int seen[$];
      string counts = "";
      hsl_tb_job job;
      hsl_tile tile;
      hsl_record rec;
      bit substituted[int];
      bit anchored[int];
      cases.add_vertices(graph, lengths);
      cases.add_edges(graph, '{0, 1, 1, 2, 2, 3, 3, 4});
      foreach (lengths[n]) anchored[n] = 1;

      // one substitution in vertices 0 and 2, two in vertex 4
      substituted[8*10] = 1;
      substituted[1040+8*20] = 1;
      substituted[1576+8*30] = 1;
      substituted[1576+8*90] = 1;
      tile = cases.read_along(graph, '{0, 1, 2, 3, 4}, substituted, 8, 8, anchored);
      job = single_job(env, graph, tile);
      rec = model_record(job, 0);
      foreach (rec.best_list[n]) begin
        seen.push_back(rec.chains[rec.best_list[n]].count);
        counts = {counts, $sformatf(" %0d", seen[n])};
      end
      $display("%s: %0d anchors, chains of%s anchors on the best graph chain, %0d items, penalty %0d",
               name, tile.anchors.size(), counts, rec.item_count, rec.penalty);
      hsl_tb_log::check(seen == expected, {
                        name, ": the model's best graph chain is not the designed 64, 65, 63, 3, 123"});
      hsl_tb_log::check(!rec.flags[FLAG_OVERFLOW], {name, ": the model overflows an item"});
      hsl_tb_log::equal(rec.penalty, 4 * job.params.x, {name, ": model penalty"});
      run_jobs(env, '{job}, name, 1_200_000);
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

      // The ring turns of one read vary with the seed (2.8 at seed 101), so a read that
      // falls short is drawn again, up to four times, before the check below fails.
      for (int attempt = 0; attempt < 4; attempt++) begin
        read = read_gen.sample(graph, 10_000, 32'h4D49_0000);
        job = single_job(env, graph, read.tile, 4, 2);
        rec = model_record(job, 0);
        words = 0;
        foreach (rec.items[n]) begin
          longint region[5];
          hsl_model model = new(job.params, job.graph);
          if (rec.items[n].overflow) continue;
          model.wavefront_words(rec.items[n].penalty, region);
          words += region[0];
        end
        wraps = real'(words) / real'(REGION_WORDS * env.rows);
        if (wraps >= 3.0) break;
      end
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

  // Chaining rate on 2,000-anchor tiles with a 120-cycle memory, per tile by the rule of
  // the algorithm specification, from the anchor result handshakes at the array's port to
  // hsl_flt. Results leave the pipeline one per anchor in issue order and a stall holds the
  // whole pipeline, so their span is the issue span, lengthened only by a rescan or an
  // output wait of the last anchors. Every tile is held to the target. The tandem-repeat
  // tile runs alone as perf_lc_repeat, so that perf_lc guards the generator tiles.
  class perf_lc extends hsl_tb_test;
    localparam int ANCHORS = 2000;
    localparam real TARGET = 0.9;
    int tiles_count = 3;
    bit repeat_tile;

    // The name comes from a function because Verilator drops the temporary
    // of a string select written straight into the super.new call.
    static function string test_name(bit repeat_tile);
      return repeat_tile ? "perf_lc_repeat" : "perf_lc";
    endfunction

    function new(bit repeat_tile = 0);
      super.new(test_name(repeat_tile));
      this.repeat_tile = repeat_tile;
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

    // A generator tile of exactly ANCHORS anchors, or null when the read has too few.
    function hsl_tile generator_tile(hsl_tb_env env, hsl_tb_read_gen read_gen,
                                     hsl_bin_graph graph, int seed);
      hsl_tb_read read = read_gen.sample(graph, 7_000, seed);
      if (read.tile.anchors.size() < ANCHORS) begin
        hsl_tb_log::fail($sformatf("%s: read %08h has only %0d anchors", name, seed,
                                   read.tile.anchors.size()));
        return null;
      end
      trim(read.tile);
      return read.tile;
    endfunction

    // Runs one job and gives the rate of the rule for each of its tiles. Counter 36 over
    // counter 37 is printed beside it, as a lower bound that also holds the graph chaining pass.
    task measure(hsl_tb_env env, hsl_tb_job job, string label, inout real rates[$]);
      int first_result = hsl_tb_lc_pkg::result_cycles.size();
      int first_query = hsl_tb_lc_pkg::query_cycles.size();
      int total = 0;
      longint anchors;
      longint cycles;
      longint gpf_wait;
      foreach (job.tiles[t]) void'(model_record(job, t));
      run_measured(env, job, name, 7_000_000);
      read_counter(env, 36, anchors);
      read_counter(env, 37, cycles);
      read_counter(env, 40, gpf_wait);
      foreach (job.tiles[t]) total += job.tiles[t].anchors.size();
      hsl_tb_log::equal(anchors, total, {name, " ", label, ": anchors counted by counter 36"});
      hsl_tb_log::equal(hsl_tb_lc_pkg::result_cycles.size() - first_result, total, {
                        name, " ", label, ": anchor results at the array's port"});
      $display("%s: %s, counter 36 over counter 37 %0d / %0d = %0.3f, path-finder wait %0d cycles",
               name, label, anchors, cycles, (cycles > 0) ? real'(anchors) / real'(cycles) : 0.0,
               gpf_wait);
      foreach (job.tiles[t]) begin
        int count = job.tiles[t].anchors.size();
        longint span;
        longint query_span;
        real rate = hsl_tb_lc_pkg::rate(hsl_tb_lc_pkg::result_cycles, first_result, count, span);
        real query_rate = hsl_tb_lc_pkg::rate(hsl_tb_lc_pkg::query_cycles, first_query, count,
                                              query_span);
        $display(
            "%s: %s tile %0d, %0d anchors from first to last result in %0d cycles, %0.3f anchors per cycle (range queries %0d cycles, %0.3f)",
            name, label, t, count, span, rate, query_span, query_rate);
        if (t > 0)
          $display("%s: %s, %0d cycles from the last result of tile %0d to the first of tile %0d",
                   name, label, hsl_tb_lc_pkg::result_cycles[first_result] -
                   hsl_tb_lc_pkg::result_cycles[first_result-1], t - 1, t);
        hsl_tb_log::target(rate >= TARGET, "chaining_rate", $sformatf(
                           "%s: %s tile %0d at %0.3f anchors per cycle, target %0.1f",
                           name,
                           label,
                           t,
                           rate,
                           TARGET
                           ));
        rates.push_back(rate);
        first_result += count;
        first_query += count;
      end
    endtask

    task body(hsl_tb_env env);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_tb_repeat_gen repeat_gen = new(env.random);
      real rates[$];
      real worst = 1.0;
      env.slave.fixed_latency(120);
      env.slave.ready_percent = 100;
      env.slave.valid_percent = 100;
      env.setup(2'b00);
      read_gen.kmer   = 12;
      read_gen.stride = 2;

      // tandem repeat on one long vertex, held to the same target
      if (repeat_tile) begin
        hsl_bin_graph graph = new();
        hsl_tile tile = new();
        byte unsigned unit[$];
        repeat_gen.unit_bases(30, unit);
        void'(repeat_gen.repeat_vertex(graph, unit, 33));
        repeat (61) foreach (unit[n]) tile.query.push_back(unit[n]);
        for (int a = 0; a < 33; a++)
        for (int b = 0; b < 61; b++)
        if (tile.anchors.size() < ANCHORS) tile.add_anchor(0, 30 * a + 30, 30 * b + 30, 30);
        measure(env, lc_job(env, graph, tile), "tandem repeat job", rates);
        check_event_counters(env, name);
        return;
      end

      // one job per generator tile
      for (int t = 0; t < tiles_count; t++) begin
        hsl_bin_graph graph = dense_bin(env, 130, 30);
        hsl_tile tile = generator_tile(env, read_gen, graph, 32'h4C43_0000 + t);
        if (tile == null) continue;
        measure(env, lc_job(env, graph, tile), $sformatf("generator job %0d", t), rates);
      end

      // two generator tiles in one job, so that the second loads and chains while the path
      // finder still works on the first
      begin
        hsl_bin_graph graph = dense_bin(env, 130, 30);
        hsl_tile first = generator_tile(env, read_gen, graph, 32'h4C43_0100);
        hsl_tile second = generator_tile(env, read_gen, graph, 32'h4C43_0101);
        if (first != null && second != null) begin
          hsl_tb_job job = lc_job(env, graph, first);
          second.read_id = first.read_id + 1;
          job.add_tile(second);
          measure(env, job, "two-tile job", rates);
        end
      end
      foreach (rates[n]) if (rates[n] < worst) worst = rates[n];
      $display("%s: slowest generator tile %0.3f anchors per cycle", name, worst);
      check_event_counters(env, name);
    endtask
  endclass

  // PE-row utilization on bubble-dense tiles by the rule of the algorithm specification, from
  // counters 16 to 31, 38 and 39. The figure of each mode comes from a probe on the array's
  // ports that adds the busy rows of every cycle to the array's mode of that cycle. The
  // path-finder wait (counter 40) and the traceback wait are reported beside it. The
  // traceback wait is the row-cycles in which a row holds an end that hsl_tbk does not take,
  // from a probe on hsl_tbk, plus the row-cycles in which a row waits for ring words, from
  // the allocation handshakes at the array's port. perf_rows_short runs a bin of short
  // bubbles instead, whose items take tens of cycles, and perf_rows_sweep one tile of the
  // sweep's own kind in the large build.
  class perf_rows extends hsl_tb_test;
    localparam real TARGET = 0.75;
    localparam int MODE_ALIGN = 1;
    localparam int MODE_EDIT = 2;
    localparam int KIND_DENSE = 0;
    localparam int KIND_SHORT = 1;
    localparam int KIND_SWEEP = 2;
    localparam longint SWEEP_WATCHDOG = 1_000_000;
    int tiles_count;
    int read_length;
    int rows;
    int kind;

    // Named by a function for the same Verilator fault as perf_lc.
    static function string test_name(int kind);
      case (kind)
        KIND_SHORT: return "perf_rows_short";
        KIND_SWEEP: return "perf_rows_sweep";
        default: return "perf_rows";
      endcase
    endfunction

    function new(int kind = KIND_DENSE, int read_length = 4000, int tiles_count = 2);
      super.new(test_name(kind));
      this.kind = kind;
      this.read_length = read_length;
      this.tiles_count = tiles_count;
      watchdog_cycles = (kind == KIND_SWEEP) ? SWEEP_WATCHDOG : 8_000_000;
    endfunction

    // Bubbles of two to four alleles of 1 to 14 bases between backbone vertices of 24 to 40, with
    // reads seeded by 15-mers, so that no allele carries an anchor.
    function hsl_tb_job short_job(hsl_tb_env env);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
      hsl_bin_graph graph = graph_gen.build_short(130, 24, 40, 1, 14);
      hsl_tb_job job;
      read_gen.kmer = 15;
      read_gen.stride = 2;
      job = single_job(env, graph, read_gen.sample(graph, read_length, 32'h5253_0000).tile, 4, 4);
      job.anchor_banks = 2;
      job.ir_banks = 8;
      job.seq_banks = 1;
      job.topo_banks = 5;
      for (int t = 1; t < tiles_count; t++)
        job.add_tile(read_gen.sample(graph, read_length, 32'h5253_0000 + t).tile);
      $display("%s: %0d bubbles of short alleles, %0d vertices", name, graph.bubbles.size(),
               graph.vertices.size());
      return job;
    endfunction

    function hsl_tb_job dense_job(hsl_tb_env env);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_bin_graph graph = dense_bin(env, 40, 100);
      hsl_tb_job job;
      job = single_job(env, graph, read_gen.sample(graph, read_length, 32'h5257_0000).tile, 4, 4);
      for (int t = 1; t < tiles_count; t++)
        job.add_tile(read_gen.sample(graph, read_length, 32'h5257_0000 + t).tile);
      return job;
    endfunction

    // One read of 1,600 to 1,800 bases on a bin of build_dense, seeded with anchors of 11 to
    // 31 bases every 3 to 12 bases and 2% spurious ones, at a memory latency of 60 cycles.
    function hsl_tb_job sweep_job(hsl_tb_env env);
      hsl_tb_dense_knobs knobs = new();
      hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_bin_graph graph = graph_gen.build_dense(knobs);
      hsl_tb_read read;
      hsl_tb_job job;
      read_gen.kmer = 11;
      read_gen.kmer_max = 31;
      read_gen.stride = 3;
      read_gen.stride_max = 12;
      read_gen.spurious_percent = 2;
      read = read_gen.sample(graph, env.random.range(1600, 1800), 32'h5257_0000);
      job = single_job(env, graph, read.tile, 4, 4);
      job.max_gap = 2000;
      job.params.max_gap = 2000;
      job.params.x = 4;
      job.params.o1 = 6;
      job.params.e1 = 2;
      job.params.o2 = 24;
      job.params.e2 = 1;
      job.params.factor = 'h20;
      job.params.slack = 30;
      job.params.min_score = 0;
      job.anchor_banks = 2;
      job.ir_banks = 10;
      job.seq_banks = 2;
      job.topo_banks = 2;
      env.slave.fixed_latency(60);
      $display(
          "%s: bin of %0d units, %0d SNP bubbles, %0d other bubbles, %0d nested and %0d zero-length alleles, image %0d bytes, read of %0d true and %0d spurious anchors",
          name, knobs.units, graph_gen.snps, graph_gen.multi, graph_gen.nested, graph_gen.empties,
          graph.image_bytes(), read.true_anchors, read.spurious_anchors);
      hsl_tb_log::check(env.rows == 16, {name, ": the sweep's tile is defined for the large build"
                        });
      return job;
    endfunction

    // Cycles from take to end of the items of one kind, from the row probe. An end is matched
    // to the last open item of its row, so an item whose end passes a later take on the same row
    // reads long, and the median is given beside the mean.
    function void item_lengths(int first, bit edit, string label);
      longint lengths[$];
      longint total = 0;
      int open_items = 0;
      int count;
      for (int n = first; n < hsl_tb_row_pkg::items.size(); n++) begin
        hsl_tb_row_pkg::hsl_tb_row_item item = hsl_tb_row_pkg::items[n];
        if (item.edit != edit) continue;
        if (item.ended < 0) open_items++;
        else lengths.push_back(item.ended - item.taken);
      end
      lengths.sort();
      count = lengths.size();
      foreach (lengths[n]) total += lengths[n];
      if (count > 0)
        $display(
            "%s: %0d %s items, cycles from take to end: median %0d, mean %0.1f, 10th and 90th percentile %0d and %0d, %0d to %0d",
            name, count, label, lengths[count/2], real'(total) / real'(count),
            lengths[count/10], lengths[(count*9)/10], lengths[0], lengths[count-1]);
      hsl_tb_log::check(count > 0, $sformatf("%s: no %s item ended", name, label));
      hsl_tb_log::equal(open_items, 0, $sformatf("%s: %s items taken and never ended", name, label
                        ));
    endfunction

    // Figures of every tile of the job from the tile probe, which must add up to the job's.
    function void tile_figures(int first, int count, longint mode_cycles[4],
                               longint mode_busy[4], longint end_wait, longint ring_wait);
      longint cycles_sum[4] = '{default: 0};
      longint busy_sum[4] = '{default: 0};
      longint wait_sum = 0;
      hsl_tb_log::equal(hsl_tb_tile_pkg::tiles.size() - first, count, {
                        name, ": tiles with alignment or edit-distance cycles"});
      for (int t = first; t < hsl_tb_tile_pkg::tiles.size(); t++) begin
        hsl_tb_tile_pkg::hsl_tb_tile_figures tile = hsl_tb_tile_pkg::tiles[t];
        foreach (cycles_sum[m]) begin
          cycles_sum[m] += tile.mode_cycles[m];
          busy_sum[m] += tile.mode_busy[m];
        end
        wait_sum += tile.end_wait + tile.ring_wait;
        $display(
            "%s: tile %0d alignment mode %0d busy row-cycles in %0d cycles, %0.3f, edit-distance mode %0d in %0d cycles, %0.3f, path-finder wait %0d cycles, traceback wait %0d row-cycles (%0d with an end not taken, %0d waiting for ring words)",
            name, t - first, tile.mode_busy[MODE_ALIGN], tile.mode_cycles[MODE_ALIGN],
            ratio(tile.mode_busy[MODE_ALIGN], tile.mode_cycles[MODE_ALIGN]),
            tile.mode_busy[MODE_EDIT], tile.mode_cycles[MODE_EDIT],
            ratio(tile.mode_busy[MODE_EDIT], tile.mode_cycles[MODE_EDIT]), tile.gpf_wait,
            tile.end_wait + tile.ring_wait, tile.end_wait, tile.ring_wait);
        hsl_tb_row_pkg::order_report(name, t - first, 0, rows, tile.first_cycle[MODE_ALIGN],
                                     tile.last_cycle[MODE_ALIGN], tile.mode_cycles[MODE_ALIGN],
                                     tile.mode_busy[MODE_ALIGN]);
        hsl_tb_row_pkg::order_report(name, t - first, 1, rows, tile.first_cycle[MODE_EDIT],
                                     tile.last_cycle[MODE_EDIT], tile.mode_cycles[MODE_EDIT],
                                     tile.mode_busy[MODE_EDIT]);
      end
      foreach (cycles_sum[m]) begin
        if (m != MODE_ALIGN && m != MODE_EDIT) continue;
        hsl_tb_log::equal(cycles_sum[m], mode_cycles[m], $sformatf(
                          "%s: cycles of mode %0d summed over the tiles", name, m));
        hsl_tb_log::equal(busy_sum[m], mode_busy[m], $sformatf(
                          "%s: busy row-cycles of mode %0d summed over the tiles", name, m));
      end
      $display("%s: traceback wait summed over the tiles %0d row-cycles", name, wait_sum);
    endfunction

    // One line with the workload and the three figures.
    function void summary(hsl_tb_job job, real utilization, real align_utilization,
                          real edit_utilization);
      string lengths = "";
      longint bases = 0;
      int listed_paths = 0;
      foreach (job.tiles[t])
        lengths = {lengths, (t > 0) ? " and " : "", $sformatf("%0d", job.tiles[t].query.size())};
      foreach (job.graph.vertices[v]) bases += job.graph.length(v);
      foreach (job.graph.bubbles[b]) listed_paths += job.graph.bubbles[b].paths.size();
      $display(
          "%s: summary: %0d %s of %s bases, bin of %0d vertices, %0d bases and %0d listed bubbles with %0d paths, utilization %0.3f, alignment mode %0.3f, edit-distance mode %0.3f",
          name, job.tiles.size(), (job.tiles.size() == 1) ? "read" : "reads", lengths,
          job.graph.vertices.size(), bases, job.graph.bubbles.size(), listed_paths, utilization,
          align_utilization, edit_utilization);
    endfunction

    function real ratio(longint busy, longint cycles);
      return (cycles > 0) ? real'(busy) / real'(rows * cycles) : 0.0;
    endfunction

    task body(hsl_tb_env env);
      longint busy = 0;
      longint align_cycles;
      longint edit_cycles;
      longint gpf_wait;
      longint spad_wait;
      longint end_wait;
      longint ring_wait;
      longint mode_cycles[4];
      longint mode_busy[4];
      int first_item;
      longint start_cycle;
      longint align_empty;
      longint align_held;
      int first_tile;
      longint port_busy[hsl_tb_flt_pkg::CLIENTS];
      longint port_access[hsl_tb_flt_pkg::CLIENTS];
      longint port_wait[hsl_tb_flt_pkg::CLIENTS];
      longint port_idle;
      longint port_cycles;
      longint item_offered;
      longint item_none;
      longint table_full;
      real utilization;
      real align_utilization;
      real edit_utilization;
      hsl_tb_job job = (kind == KIND_SHORT) ? short_job(env) :
          (kind == KIND_SWEEP) ? sweep_job(env) : dense_job(env);
      rows = env.rows;

      // The small build's IR half holds the path records of fewer pairs.
      if (env.rows == 4) begin
        job.params.k = 2;
        job.params.kgc = 2;
        job.anchor_banks = 2;
        job.ir_banks = 10;
        job.seq_banks = 1;
        job.topo_banks = 3;
      end

      // one bubble per pair
      if (kind == KIND_SHORT) job.params.kgc = 1;
      foreach (job.tiles[t]) begin
        hsl_record rec = model_record(job, t);
        int edit_items = 0;
        foreach (rec.pairs[n])
        if (rec.pairs[n].paths.size() > 1) edit_items += rec.pairs[n].paths.size();
        $display(
            "%s: tile %0d of %0d bases and %0d anchors, %0d edit-distance and %0d alignment items in the model",
            name, t, job.tiles[t].query.size(), job.tiles[t].anchors.size(), edit_items,
            rec.items.size());
        hsl_tb_log::check(!rec.ir_overflow, $sformatf("%s: tile %0d overflows its IR half", name, t
                          ));
      end
      env.setup(2'b00);
      env.regs.write_ok(12'h070, 32'h1);
      end_wait = hsl_tb_tbk_pkg::end_wait;
      ring_wait = hsl_tb_row_pkg::ring_wait;
      mode_cycles = hsl_tb_row_pkg::mode_cycles;
      mode_busy = hsl_tb_row_pkg::mode_busy;
      first_item = hsl_tb_row_pkg::items.size();
      start_cycle = hsl_tb_row_pkg::cycle;
      align_empty = hsl_tb_row_pkg::align_idle_empty;
      align_held = hsl_tb_row_pkg::align_idle_held;
      hsl_tb_tile_pkg::close_run();
      first_tile = hsl_tb_tile_pkg::tiles.size();
      port_busy = hsl_tb_flt_pkg::edit_busy;
      port_access = hsl_tb_flt_pkg::edit_access;
      port_wait = hsl_tb_flt_pkg::edit_wait;
      port_idle = hsl_tb_flt_pkg::edit_idle;
      port_cycles = hsl_tb_flt_pkg::edit_cycles;
      item_offered = hsl_tb_flt_pkg::item_offered;
      item_none = hsl_tb_flt_pkg::item_none;
      table_full = hsl_tb_flt_pkg::table_full;
      env.submit('{job});
      env.collect('{job}, name, 7_000_000);
      env.wait_cycles(20);
      hsl_tb_tile_pkg::close_run();
      end_wait = hsl_tb_tbk_pkg::end_wait - end_wait;
      ring_wait = hsl_tb_row_pkg::ring_wait - ring_wait;
      foreach (mode_cycles[m]) begin
        mode_cycles[m] = hsl_tb_row_pkg::mode_cycles[m] - mode_cycles[m];
        mode_busy[m] = hsl_tb_row_pkg::mode_busy[m] - mode_busy[m];
      end

      // counters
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
      align_utilization = (mode_cycles[MODE_ALIGN] > 0) ?
          real'(mode_busy[MODE_ALIGN]) / real'(env.rows * mode_cycles[MODE_ALIGN]) : 0.0;
      edit_utilization = (mode_cycles[MODE_EDIT] > 0) ?
          real'(mode_busy[MODE_EDIT]) / real'(env.rows * mode_cycles[MODE_EDIT]) : 0.0;

      // figures of the job
      item_lengths(first_item, 1, "edit-distance");
      item_lengths(first_item, 0, "alignment");
      $display(
          "%s: %0d busy row-cycles over %0d alignment and %0d edit-distance cycles, utilization %0.3f",
          name, busy, align_cycles, edit_cycles, utilization);
      $display(
          "%s: alignment mode %0d busy row-cycles in %0d cycles, %0.3f, edit-distance mode %0d in %0d cycles, %0.3f (array mode port)",
          name, mode_busy[MODE_ALIGN], mode_cycles[MODE_ALIGN], align_utilization,
          mode_busy[MODE_EDIT], mode_cycles[MODE_EDIT], edit_utilization);
      $display(
          "%s: path-finder wait %0d cycles, traceback wait %0d row-cycles (%0d with an end not taken, %0d waiting for ring words), counter 41 %0d cycles",
          name, gpf_wait, end_wait + ring_wait, end_wait, ring_wait, spad_wait);

      tile_figures(first_tile, job.tiles.size(), mode_cycles, mode_busy, end_wait, ring_wait);
      summary(job, utilization, align_utilization, edit_utilization);

      // checks
      hsl_tb_log::check(mode_cycles[MODE_ALIGN] > 0 && mode_cycles[MODE_EDIT] > 0, $sformatf(
                        "%s: %0d alignment-mode and %0d edit-distance-mode cycles, both needed",
                        name,
                        mode_cycles[MODE_ALIGN],
                        mode_cycles[MODE_EDIT]
                        ));
      hsl_tb_row_pkg::align_report(name, env.rows, start_cycle, align_empty, align_held);
      // filter port in edit-distance mode
      port_idle = hsl_tb_flt_pkg::edit_idle - port_idle;
      port_cycles = hsl_tb_flt_pkg::edit_cycles - port_cycles;
      $display("%s: filter port in %0d edit-distance cycles, %0d of them with no access held",
               name, port_cycles, port_idle);
      $display(
          "%s: edit-distance items in edit-distance cycles: %0d offered and not taken, %0d with none offered, %0d with the pair table full",
          name, hsl_tb_flt_pkg::item_offered - item_offered, hsl_tb_flt_pkg::item_none - item_none,
          hsl_tb_flt_pkg::table_full - table_full);
      foreach (port_busy[c]) begin
        port_busy[c] = hsl_tb_flt_pkg::edit_busy[c] - port_busy[c];
        port_access[c] = hsl_tb_flt_pkg::edit_access[c] - port_access[c];
        port_wait[c] = hsl_tb_flt_pkg::edit_wait[c] - port_wait[c];
        if (port_busy[c] + port_wait[c] > 0)
          $display(
              "%s: filter port client %0d (%s) %0d accesses, held %0d cycles, %0.3f of the cycles, waited %0d cycles",
              name, c, hsl_tb_flt_pkg::client_name(c), port_access[c], port_busy[c],
              (port_cycles > 0) ? real'(port_busy[c]) / real'(port_cycles) : 0.0,
              port_wait[c]);
      end
      hsl_tb_log::equal(mode_busy[MODE_ALIGN] + mode_busy[MODE_EDIT], busy, {
                        name, ": busy row-cycles of both modes against counters 16 to 31"});
      hsl_tb_log::target(utilization >= TARGET, "row_utilization", $sformatf(
                         "%s: utilization %0.3f, target %0.2f", name, utilization, TARGET));
      hsl_tb_log::target(
          align_utilization >= TARGET, "row_utilization_alignment", $sformatf(
          "%s: alignment-mode utilization %0.3f, target %0.2f", name, align_utilization, TARGET));
      hsl_tb_log::target(
          edit_utilization >= TARGET, "row_utilization_edit", $sformatf(
          "%s: edit-distance-mode utilization %0.3f, target %0.2f", name, edit_utilization, TARGET
          ));
      check_event_counters(env, name);
    endtask
  endclass
endpackage

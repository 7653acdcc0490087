// End-to-end tests of IR halves of one bank: overflow after bubbles and hand-overs through a busy bank.
package hsl_top_buffer_tests_pkg;
  import hsl_model_pkg::*;
  import hsl_tb_pkg::*;
  import hsl_top_tests_pkg::*;
  import hsl_top_path_tests_pkg::*;

  // SHARED STEPS

  // Split of 4, 1, 2 and 9 banks per half (A, I, S, T), so each IR half is one bank.
  function automatic void one_ir_bank(hsl_tb_job job);
    job.anchor_banks = 4;
    job.ir_banks = 1;
    job.seq_banks = 2;
    job.topo_banks = 9;
  endfunction

  function automatic int multi_path_pairs(hsl_record rec, int last_chain);
    int count = 0;
    foreach (rec.pairs[n]) if (rec.pairs[n].b <= last_chain && rec.pairs[n].paths.size() > 1) count++;
    return count;
  endfunction

  function automatic int edit_items_taken();
    int count = 0;
    foreach (hsl_tb_row_pkg::items[n]) count += hsl_tb_row_pkg::items[n].edit;
    return count;
  endfunction

  // Appends a vertex of the given bases to the read with one anchor over all of it.
  function automatic void read_vertex(hsl_bin_graph graph, hsl_tile tile, int vertex);
    foreach (graph.vertices[vertex].bases[n]) tile.query.push_back(graph.vertices[vertex].bases[n]);
    tile.add_anchor(vertex, graph.length(vertex), tile.query.size(), graph.length(vertex));
  endfunction

  // ==========================================================================
  // IR OVERFLOW AFTER BUBBLES
  // ==========================================================================

  // Listed SNP bubbles at the start of the read, whose pair words and path records of several
  // paths are written first, then a tile end with IR_OVERFLOW: in one job a line of chains
  // fills the lower half with links, chains and pair words, in the other a wide bubble fills
  // the upper half with path records. Each tile must end with the model's header-only record
  // and no edit-distance item may reach a row.
  class top_overflow_after_bubbles extends hsl_tb_test;
    localparam int BUBBLES = 4;

    function new();
      super.new("top_overflow_after_bubbles");
      watchdog_cycles = 2_000_000;
    endfunction

    // Backbone vertex 0, then the bubbles, each closed by a 30-base backbone vertex.
    // Returns the last backbone vertex.
    function int bubbles_first(hsl_tb_cases cases, hsl_bin_graph graph, hsl_tile tile);
      int entry;
      cases.add_vertices(graph, '{30});
      entry = 0;
      read_vertex(graph, tile, entry);
      for (int n = 0; n < BUBBLES; n++) begin
        int first;
        int second;
        int exit_vertex;
        hsl_bubble bubble;
        cases.add_vertices(graph, '{1 + n % 2, 2});
        first = graph.vertices.size() - 2;
        second = graph.vertices.size() - 1;
        cases.add_vertices(graph, '{30});
        exit_vertex = graph.vertices.size() - 1;
        cases.add_edges(graph, '{entry, first, entry, second, first, exit_vertex, second, exit_vertex});
        bubble = graph.add_bubble(entry, exit_vertex, n);
        bubble.add_path('{first});
        bubble.add_path('{second});
        foreach (graph.vertices[first].bases[b]) tile.query.push_back(graph.vertices[first].bases[b]);
        read_vertex(graph, tile, exit_vertex);
        entry = exit_vertex;
      end
      return entry;
    endfunction

    // Lower half: at K_gc 7 every chain adds up to seven pair words, so the line's chains
    // pass the middle of the half well after the bubbles' pairs.
    function hsl_tb_job pair_list_job(hsl_tb_env env, hsl_tb_cases cases, int line, bit whole);
      hsl_bin_graph graph = new();
      hsl_tile tile = new();
      hsl_tb_job job;
      int entry = bubbles_first(cases, graph, tile);
      for (int n = 0; whole && n < line; n++) begin
        cases.add_vertices(graph, '{30});
        cases.add_edges(graph, '{entry, graph.vertices.size() - 1});
        entry = graph.vertices.size() - 1;
        read_vertex(graph, tile, entry);
      end
      job = single_job(env, graph, tile, 2, 7);
      one_ir_bank(job);
      return job;
    endfunction

    // Upper half: a listed bubble of alleles of one-base vertices whose path records do not
    // fit beside the earlier bubbles' records.
    function hsl_tb_job path_record_job(hsl_tb_env env, hsl_tb_cases cases, int alleles,
                                        int length, bit whole);
      hsl_bin_graph graph = new();
      hsl_tile tile = new();
      hsl_tb_job job;
      int entry = bubbles_first(cases, graph, tile);
      if (whole) begin
        int first = graph.vertices.size();
        int exit_vertex = first + alleles * length;
        hsl_bubble bubble;
        for (int n = 0; n < alleles * length; n++) void'(graph.add_vertex('{0}));
        cases.add_vertices(graph, '{30});
        bubble = graph.add_bubble(entry, exit_vertex, 0);
        for (int a = 0; a < alleles; a++) begin
          int interior[$];
          for (int n = 0; n < length; n++) interior.push_back(first + length * a + n);
          graph.add_edge(entry, interior[0]);
          for (int n = 0; n + 1 < length; n++) graph.add_edge(interior[n], interior[n+1]);
          graph.add_edge(interior[length-1], exit_vertex);
          bubble.add_path(interior);
        end
        repeat (length) tile.query.push_back(0);
        read_vertex(graph, tile, exit_vertex);
      end
      job = single_job(env, graph, tile, 2, 1);
      one_ir_bank(job);
      return job;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_job jobs[$];
      hsl_tb_job prefixes[$];
      bit is_large = (env.rows == 16);
      int line = is_large ? 80 : 24;
      int alleles = is_large ? 32 : 25;
      int length = is_large ? 64 : 14;
      int items_before;

      jobs.push_back(pair_list_job(env, cases, line, 1));
      prefixes.push_back(pair_list_job(env, cases, line, 0));
      jobs.push_back(path_record_job(env, cases, alleles, length, 1));
      prefixes.push_back(path_record_job(env, cases, alleles, length, 0));

      // the bubbles alone fit, and the whole tile overflows after their pairs
      foreach (jobs[n]) begin
        hsl_record rec = model_record(jobs[n], 0);
        hsl_record prefix = model_record(prefixes[n], 0);
        string where = $sformatf("%s: job %0d", name, n);
        hsl_tb_log::check(rec.ir_overflow, {where, ": the model does not end the tile with IR_OVERFLOW"});
        hsl_tb_log::check(!prefix.ir_overflow, {where, ": the bubbles alone overflow in the model"});
        hsl_tb_log::equal(multi_path_pairs(prefix, BUBBLES), multi_path_pairs(rec, BUBBLES), {
                          where, ": pairs of several paths among the bubbles"});
        hsl_tb_log::check(multi_path_pairs(rec, BUBBLES) >= BUBBLES, {
                          where, ": fewer pairs of several paths than bubbles"});
        $display("%s: %0d chains, %0d pairs, %0d of several paths before the overflow", where,
                 rec.chains.size(), rec.pairs.size(), multi_path_pairs(rec, BUBBLES));
      end
      prefixes.delete();

      items_before = edit_items_taken();
      run_jobs(env, jobs, name, 1_500_000);
      hsl_tb_log::equal(edit_items_taken() - items_before, 0, {
                        name, ": edit-distance items taken by rows for tiles that overflowed"});
    endtask
  endclass

  // ==========================================================================
  // HAND-OVERS THROUGH ONE BANK
  // ==========================================================================

  // Bubble-rich tiles in IR halves of one bank, so that the filter's record writes and the
  // write source's reads, and the path finder's path records and the reads of the feeder
  // and the filter, all wait for one bank. Every record and completion must equal the
  // model's, and the filter's writes and the feeder's path reads must have waited for the
  // bank. The path finder writes its records during LC, when only the filter shares the bank,
  // so whether a path record write waits is printed and not required.
  class top_ir_one_bank extends hsl_tb_test;
    localparam int JOBS = 2;
    localparam int DRAWS = 400;

    function new();
      super.new("top_ir_one_bank");
      watchdog_cycles = 3_000_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_bin_knobs knobs = new();
      hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_bin_graph graph;
      hsl_tb_job jobs[$];
      bit is_large = (env.rows == 16);
      int min_read = is_large ? 800 : 250;
      int max_read = is_large ? 2400 : 700;
      int tiles = is_large ? 4 : 8;
      int edit_pairs = 0;
      int draws = 0;

      read_gen.kmer = 12;
      read_gen.stride = 6;
      knobs.bubbles = 40;
      knobs.snp_weight = 3;
      knobs.indel_weight = 2;
      knobs.empty_weight = 1;
      knobs.nested_weight = 1;
      knobs.allele_weight = 2;
      knobs.listed_percent = 70;
      graph = graph_gen.build(knobs);

      // tiles that fit one bank per half and have pairs of several paths
      for (int j = 0; j < JOBS; j++) begin
        hsl_job_params params = env.default_params();
        hsl_tb_job job;
        params.k = 3;
        params.kgc = 4;
        job = env.new_job(params, graph);
        one_ir_bank(job);
        while (job.tiles.size() < tiles && draws < DRAWS) begin
          hsl_tb_read read = read_gen.sample(
              graph, env.random.range(min_read, max_read), 32'h1B00_0000 + 32'h100 * j + draws
          );
          hsl_record rec;
          int several;
          draws++;
          job.add_tile(read.tile);
          rec = model_record(job, job.tiles.size() - 1);
          several = multi_path_pairs(rec, 1 << 30);
          if (rec.ir_overflow || rec.flags[FLAG_UNMAPPED] || several == 0) begin
            job.tiles.pop_back();
            job.record_capacity.pop_back();
            continue;
          end
          edit_pairs += several;
        end
        hsl_tb_log::equal(job.tiles.size(), tiles, $sformatf(
                          "%s: tiles that fit one IR bank with a pair of several paths, job %0d", name, j));
        jobs.push_back(job);
      end
      $display("%s: %0d tiles kept of %0d drawn, %0d pairs of several paths", name, JOBS * tiles,
               draws, edit_pairs);

      hsl_tb_glb_wait_pkg::clear();
      run_jobs(env, jobs, name, 2_500_000);

      // the hand-overs met a busy bank
      for (int p = 0; p < hsl_tb_glb_wait_pkg::PORTS; p++)
        $display("%s: port %0d: %0d reads (%0d waited), %0d writes (%0d waited)", name, p,
                 hsl_tb_glb_wait_pkg::reads[p], hsl_tb_glb_wait_pkg::delayed_reads[p],
                 hsl_tb_glb_wait_pkg::writes[p], hsl_tb_glb_wait_pkg::delayed_writes[p]);
      $display("%s: reads within %0d cycles of another port's write of the word: 6 to 1 %0d, 3 to 5 %0d, 3 to 6 %0d",
               name, hsl_tb_glb_wait_pkg::CLOSE_CYCLES, hsl_tb_glb_wait_pkg::close_reads[6][1],
               hsl_tb_glb_wait_pkg::close_reads[3][5], hsl_tb_glb_wait_pkg::close_reads[3][6]);
      hsl_tb_log::check(hsl_tb_glb_wait_pkg::delayed_writes[6] > 0, {
                        name, ": no write of the filter waited for its bank"});
      hsl_tb_log::check(hsl_tb_glb_wait_pkg::delayed_reads[5] > 0, {
                        name, ": no path read of the feeder waited for its bank"});
      hsl_tb_log::check(hsl_tb_glb_wait_pkg::close_reads[6][1] > 0, {
                        name, ": no read of the write source closely followed a write of the filter"});
    endtask
  endclass

endpackage

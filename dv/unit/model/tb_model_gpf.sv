// Self-test of the model's shortest-k search against hand cases and the enumerator.
module tb_model_gpf;
  import hsl_model_pkg::*;
  import hsl_model_test_pkg::*;

  hsl_check tally = new("tb_model_gpf");
  int unsigned seed = 1;

  // WATCHDOG
  initial begin
    #100000;
    $error("tb_model_gpf: watchdog");
    $finish;
  end

  function automatic hsl_model new_model(hsl_bin_graph graph, int k);
    hsl_job_params params = new();
    hsl_model model;
    params.k = k;
    model = new(params, graph);
    return model;
  endfunction

  function automatic void add_plain(hsl_bin_graph graph, int count, int length);
    byte unsigned bases[$];
    repeat (length) bases.push_back(0);
    repeat (count) void'(graph.add_vertex(bases));
  endfunction

  function automatic string path_text(hsl_path path);
    string text = "";
    foreach (path.vertices[n]) text = {text, $sformatf("%0d ", path.vertices[n])};
    return $sformatf("[%s] distance %0d rank %0d", text, path.distance, path.rank);
  endfunction

  function automatic bit same_path(hsl_path a, hsl_path b);
    if (a.distance != b.distance || a.rank != b.rank) return 0;
    if (a.vertices.size() != b.vertices.size()) return 0;
    foreach (a.vertices[n]) if (a.vertices[n] != b.vertices[n]) return 0;
    return 1;
  endfunction

  // Diamond with a direct edge: 0 -> {2, 1, 3}, 1 -> 3, 2 -> 3, lengths 10, 3, 3, 10.
  task automatic test_diamond();
    hsl_bin_graph graph = new();
    hsl_model model;
    hsl_search_result result;
    add_plain(graph, 1, 10);
    add_plain(graph, 2, 3);
    add_plain(graph, 1, 10);
    graph.add_edge(0, 2);
    graph.add_edge(0, 1);
    graph.add_edge(0, 3);
    graph.add_edge(1, 3);
    graph.add_edge(2, 3);
    model = new_model(graph, 4);

    // r_end(a) 10 and r_start(b) 2: [0 3] is 2, [0 1 3] and [0 2 3] are 5 and tie
    result = model.shortest_k(0, 10, 3, 2, 100);
    tally.equal(result.paths.size(), 3, "diamond path count");
    tally.check(!result.truncated, "diamond not truncated");
    if (result.paths.size() == 3) begin
      tally.equal(result.paths[0].vertices.size(), 2, "rank 0 is the direct edge");
      tally.equal(result.paths[0].distance, 2, "rank 0 distance");
      tally.equal(result.paths[1].vertices[1], 1, "rank 1 goes through vertex 1");
      tally.equal(result.paths[1].distance, 5, "rank 1 distance");
      tally.equal(result.paths[2].vertices[1], 2, "rank 2 goes through vertex 2");
    end

    // threshold 4 keeps only the direct edge, k 2 keeps two paths
    result = model.shortest_k(0, 10, 3, 2, 4);
    tally.equal(result.paths.size(), 1, "threshold keeps one path");
    model.params.k = 2;
    result = model.shortest_k(0, 10, 3, 2, 100);
    tally.equal(result.paths.size(), 2, "k 2 keeps two paths");

    // threshold from the job: (0x20 * 100 >> 4) + 16 and its clamp
    model.params.factor = 'h20;
    model.params.slack = 16;
    tally.equal(model.threshold(100), 216, "threshold");
    model.params.factor = 'hFF;
    model.params.slack = 65535;
    tally.equal(model.threshold(65535), (1 << 20) - 1, "threshold clamp");
    #1;
  endtask

  // Settlement limit: 0 -> {1..5} -> 6 -> 7, all of length 1, k 1.
  //   Vertices 1 to 5 pop and each inserts vertex 6 at distance 2. The first pop of 6
  //   settles it and inserts the target, the other four are discarded, then the target pops.
  //   Nodes: source, 1 to 5, 6 and the target = 8. Pops: 5 + 5 + 1 = 11.
  task automatic test_settlement();
    hsl_bin_graph graph = new();
    hsl_model model;
    hsl_search_result result;
    add_plain(graph, 8, 1);
    for (int v = 1; v <= 5; v++) begin
      graph.add_edge(0, v);
      graph.add_edge(v, 6);
    end
    graph.add_edge(6, 7);
    model = new_model(graph, 1);
    result = model.shortest_k(0, 1, 7, 1, 100);
    tally.equal(result.paths.size(), 1, "settlement: one path");
    tally.equal(result.nodes, 8, "settlement: nodes");
    tally.equal(result.pops, 11, "settlement: pops");
    if (result.paths.size() == 1) tally.equal(result.paths[0].vertices[1], 1, "settlement: via 1");
    model.params.k = 2;
    result = model.shortest_k(0, 1, 7, 1, 100);
    // second settlement of 6 comes from vertex 2 and adds one node and one target entry
    tally.equal(result.paths.size(), 2, "settlement k 2: paths");
    tally.equal(result.nodes, 10, "settlement k 2: nodes");
    #1;
  endtask

  // 300 parallel vertices overflow the heap at the first expansion.
  //   Inserts of vertices 257 to 300 are dropped. Vertices 1 to 256 pop in ID order,
  //   each adds one target entry, then the target entries pop in parent order.
  task automatic test_heap_overflow();
    hsl_bin_graph graph = new();
    hsl_model model;
    hsl_search_result result;
    add_plain(graph, 1, 8);
    add_plain(graph, 300, 5);
    add_plain(graph, 1, 8);
    for (int v = 1; v <= 300; v++) begin
      graph.add_edge(0, v);
      graph.add_edge(v, 301);
    end
    model = new_model(graph, 1);
    result = model.shortest_k(0, 8, 301, 0, 1000);
    tally.check(result.truncated, "heap overflow sets truncation");
    tally.equal(result.heap_max, 256, "heap never holds more than 256");
    tally.equal(result.paths.size(), 1, "search goes on after the overflow");
    tally.equal(result.nodes, 258, "node count");
    if (result.paths.size() == 1) begin
      tally.equal(result.paths[0].vertices[1], 1, "path through vertex 1");
      tally.equal(result.paths[0].distance, 5, "path distance");
    end
    model.params.k = 4;
    result = model.shortest_k(0, 8, 301, 0, 1000);
    tally.equal(result.paths.size(), 4, "four paths");
    if (result.paths.size() == 4) tally.equal(result.paths[3].vertices[1], 4, "rank 3 through 4");
    #1;
  endtask

  // A long line of vertices fills the node store, and a 301-vertex path is not stored.
  task automatic test_node_store();
    hsl_bin_graph graph = new();
    hsl_model model;
    hsl_search_result result;
    add_plain(graph, 4201, 1);
    for (int v = 0; v < 4200; v++) graph.add_edge(v, v + 1);
    model = new_model(graph, 1);
    result = model.shortest_k(0, 1, 4200, 1, (1 << 20) - 1);
    tally.check(result.truncated, "full node store sets truncation");
    tally.equal(result.nodes, 4096, "node store size");
    tally.equal(result.paths.size(), 0, "no path when the store fills");

    result = model.shortest_k(0, 1, 300, 1, (1 << 20) - 1);
    tally.check(result.truncated, "path over 256 vertices sets truncation");
    tally.equal(result.paths.size(), 0, "path over 256 vertices not stored");
    result = model.shortest_k(0, 1, 255, 1, (1 << 20) - 1);
    tally.check(!result.truncated, "path of 256 vertices is stored");
    tally.equal(result.paths.size(), 1, "path of 256 vertices");
    #1;
  endtask

  // Random small DAGs: the search and the enumerator must agree path for path.
  task automatic test_random();
    hsl_random random = new(seed);
    int compared = 0;
    for (int round = 0; round < 400; round++) begin
      hsl_bin_graph graph = random_dag(random, 4 + random.below(9), 4, 35);
      hsl_path_enumerator enumerator = new(graph);
      hsl_model model = new_model(graph, 1 + random.below(4));
      hsl_search_result result;
      hsl_path expected[$];
      int va = random.below(graph.vertices.size() - 1);
      int vb = va + 1 + random.below(graph.vertices.size() - va - 1);
      int r_end_a = 1 + random.below(graph.length(va));
      int r_start_b = random.below(graph.length(vb) + 1);
      longint limit = (random.below(3) == 0) ? 4 + random.below(12) : 1000;
      result = model.shortest_k(va, r_end_a, vb, r_start_b, limit);
      enumerator.enumerate(va, r_end_a, vb, r_start_b, limit, model.params.k, expected);
      tally.check(!result.truncated, $sformatf("round %0d truncated", round));
      tally.equal(result.paths.size(), expected.size(), $sformatf("round %0d path count", round));
      if (result.paths.size() == expected.size())
        foreach (expected[n])
          tally.check(same_path(result.paths[n], expected[n]),
                      $sformatf("round %0d rank %0d: search %s, enumerator %s", round, n,
                                path_text(result.paths[n]), path_text(expected[n])));
      compared += expected.size();
    end
    $display("tb_model_gpf: %0d paths compared with the enumerator", compared);
    tally.check(compared > 300, "enough paths compared");
    #1;
  endtask

  // IR half of one small-build bank: 128 words below the middle and 128 above.
  task automatic test_ir_overflow();
    hsl_random random = new(seed);
    for (int alleles = 25; alleles <= 26; alleles++) begin
      hsl_bin_graph graph = new();
      hsl_model model;
      hsl_tile tile = new();
      hsl_record rec;
      hsl_bubble bubble;
      byte unsigned bases[$];
      int exit_vertex = 1 + 14 * alleles;

      // each allele has 14 interior vertices, so its record is 1 + 16/4 = 5 words
      random.bases(60, bases);
      void'(graph.add_vertex(bases));
      add_plain(graph, 14 * alleles, 1);
      random.bases(60, bases);
      void'(graph.add_vertex(bases));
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
      foreach (graph.vertices[exit_vertex].bases[n]) tile.query.push_back(graph.vertices[exit_vertex].bases[n]);
      tile.add_anchor(0, 60, 60, 60);
      tile.add_anchor(exit_vertex, 60, 134, 60);
      model = new_model(graph, 4);
      model.params.rows = 4;
      model.params.ir_banks = 1;
      rec = model.map_tile(tile);
      tally.equal(rec.ir_overflow, alleles > 25, $sformatf("path records of %0d alleles", alleles));
    end

    // 20 chains on a line, gap G = 0 so that only neighbours pass the gap rule:
    // 5 link words, 20 chain words and 99 (K_gc 6) or 112 (K_gc 7) pair results
    for (int kgc = 6; kgc <= 7; kgc++) begin
      hsl_bin_graph graph = new();
      hsl_model model;
      hsl_tile tile = new();
      hsl_record rec;
      for (int v = 0; v < 20; v++) begin
        byte unsigned bases[$];
        random.bases(30, bases);
        void'(graph.add_vertex(bases));
        if (v > 0) graph.add_edge(v - 1, v);
        foreach (bases[n]) tile.query.push_back(bases[n]);
        tile.add_anchor(v, 30, 30 * v + 30, 30);
      end
      model = new_model(graph, 4);
      model.params.rows = 4;
      model.params.ir_banks = 1;
      model.params.kgc = kgc;
      model.params.max_gap = 0;
      rec = model.map_tile(tile);
      tally.equal(rec.chains.size(), 20, "chains on the line");
      tally.equal(rec.ir_overflow, kgc > 6, $sformatf("chain table and pair list at K_gc %0d", kgc));
    end
    #1;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    test_diamond();
    test_settlement();
    test_heap_overflow();
    test_node_store();
    test_random();
    test_ir_overflow();
    tally.finish();
  end
endmodule

// Self-test of the model's mapping quality, whole-tile records, capacity and traffic.
module tb_model_record;
  import hsl_model_pkg::*;
  import hsl_model_test_pkg::*;

  hsl_check tally = new("tb_model_record");
  int unsigned seed = 1;

  // WATCHDOG
  initial begin
    #100000;
    $error("tb_model_record: watchdog");
    $finish;
  end

  function automatic hsl_job_params new_params();
    hsl_job_params params = new();
    params.gamma = 'h0400;
    params.max_gap = 1000;
    params.k = 4;
    params.kgc = 4;
    params.factor = 'h20;
    params.slack = 16;
    params.min_score = 0;
    params.rows = 16;
    return params;
  endfunction

  function automatic int add_text_vertex(hsl_bin_graph graph, string text);
    byte unsigned bases[$];
    text_bases(text, bases);
    return graph.add_vertex(bases);
  endfunction

  function automatic void append_vertex(hsl_tile tile, hsl_bin_graph graph, int vertex);
    foreach (graph.vertices[vertex].bases[n]) tile.query.push_back(graph.vertices[vertex].bases[n]);
  endfunction

  // Every record the model builds must pass its own CIGAR checker.
  function automatic void check_own_cigar(hsl_model model, hsl_tile tile, hsl_record rec,
                                          string name);
    longint penalty;
    string error = model.check_cigar(rec.cigar, tile.query, rec, penalty);
    tally.check(error == "", {name, ": model CIGAR rejected: ", error});
    tally.equal(penalty, rec.penalty, {name, ": CIGAR penalty"});
  endfunction

  function automatic void check_path(hsl_record rec, int expected[$], string name);
    tally.equal(rec.path.size(), expected.size(), {name, ": path length"});
    if (rec.path.size() == expected.size())
      foreach (expected[n]) tally.equal(rec.path[n], expected[n], $sformatf("%s: path %0d", name, n));
  endfunction

  // s1 1024, s2 512: e 10, m 0, R 32768, (60*512*32768 + 2^24) >> 25 = 30
  // s1 3, s2 1: e 1, m 128, R 21845, (1310700 + 2^15) >> 16 = 20, mapq 40
  // s1 100, s2 90: e 6, m 144, R 20972, (113248800 + 2^20) >> 21 = 54, mapq 6
  task automatic test_mapq();
    hsl_random random = new(seed);
    tally.equal(hsl_model::reciprocal(0), 32768, "R[0]");
    tally.equal(hsl_model::reciprocal(255), 16416, "R[255]");
    tally.equal(hsl_model::mapq(0, 0), 0, "s1 zero");
    tally.equal(hsl_model::mapq(-80, 0), 0, "s1 negative");
    tally.equal(hsl_model::mapq(500, 0), 60, "no second");
    tally.equal(hsl_model::mapq(500, -40), 60, "negative second");
    tally.equal(hsl_model::mapq(500, 500), 0, "equal scores");
    tally.equal(hsl_model::mapq(500, 700), 0, "second above best");
    tally.equal(hsl_model::mapq(1024, 512), 30, "half");
    tally.equal(hsl_model::mapq(3, 1), 40, "one third");
    tally.equal(hsl_model::mapq(100, 90), 6, "ninety percent");
    tally.equal(hsl_model::mapq((1 << 23) - 1, (1 << 23) - 2), 0, "largest scores");
    for (int n = 0; n < 2000; n++) begin
      int s1 = 1 + random.below((1 << 23) - 1);
      int s2 = random.below(s1);
      real exact = 60.0 * (1.0 - real'(s2) / real'(s1));
      real error = real'(hsl_model::mapq(s1, s2)) - exact;
      if (error < 0.0) error = -error;
      tally.check(error <= 1.0, $sformatf("mapq(%0d, %0d) off by %f", s1, s2, error));
    end
    #1;
  endtask

  // Two vertices in a line and an exact read, worked by hand.
  //   Each vertex: anchors (10, 10) and (20, 20) of span 10, f = 160 + 160 = 320.
  //   Pair (0, 1): E 0, one path of distance 0, g(1) = 320 + 320 - P4(0) = 640.
  task automatic test_line();
    hsl_bin_graph graph = new();
    hsl_tile tile = new();
    hsl_model model;
    hsl_record rec;
    int path[$] = '{0, 1};
    void'(add_text_vertex(graph, "ACGTTGCAACGGTACCATGA"));
    void'(add_text_vertex(graph, "TTGACCGTAGGCATCAGTCA"));
    graph.add_edge(0, 1);
    append_vertex(tile, graph, 0);
    append_vertex(tile, graph, 1);
    tile.add_anchor(0, 10, 10, 10);
    tile.add_anchor(0, 20, 20, 10);
    tile.add_anchor(1, 10, 30, 10);
    tile.add_anchor(1, 20, 40, 10);
    model = new(new_params(), graph);
    rec = model.map_tile(tile);
    tally.equal(rec.chains.size(), 2, "line: chains");
    tally.equal(rec.chains[0].score, 320, "line: chain 0 score");
    tally.equal(rec.score, 640, "line: score");
    tally.equal(rec.second, 0, "line: second");
    tally.check(rec.flags[FLAG_NO_SECOND], "line: NO_SECOND");
    tally.equal(rec.mapq, 60, "line: mapq");
    tally.equal(rec.chain_count, 2, "line: chain count");
    tally.equal(rec.item_count, 4, "line: items, empty bridge left out");
    tally.equal(rec.penalty, 0, "line: penalty");
    tally.equal(rec.query_start, 0, "line: query start");
    tally.equal(rec.query_end, 40, "line: query end");
    tally.equal(rec.ref_start, 0, "line: ref start");
    tally.equal(rec.ref_end, 20, "line: ref end");
    tally.equal(rec.cigar.size(), 1, "line: one = run");
    check_path(rec, path, "line");
    check_own_cigar(model, tile, rec, "line");
    #1;
  endtask

  // SNP diamond found by the search: the read takes allele C (vertex 2).
  //   Paths [0 1 3] and [0 2 3] both have distance 1, and the backward order puts 1 first.
  //   Edit distances against the gap C are 1 and 0, so rank 1 is the bridge.
  task automatic test_diamond();
    hsl_bin_graph graph = new();
    hsl_tile tile = new();
    hsl_model model;
    hsl_record rec;
    int path[$] = '{0, 2, 3};
    void'(add_text_vertex(graph, "ACGTTGCAACGGTACCATGA"));
    void'(add_text_vertex(graph, "A"));
    void'(add_text_vertex(graph, "C"));
    void'(add_text_vertex(graph, "TTGACCGTAGGCATCAGTCA"));
    graph.add_edge(0, 1);
    graph.add_edge(0, 2);
    graph.add_edge(1, 3);
    graph.add_edge(2, 3);
    append_vertex(tile, graph, 0);
    append_vertex(tile, graph, 2);
    append_vertex(tile, graph, 3);
    tile.add_anchor(0, 10, 10, 10);
    tile.add_anchor(0, 20, 20, 10);
    tile.add_anchor(3, 10, 31, 10);
    tile.add_anchor(3, 20, 41, 10);
    model = new(new_params(), graph);
    rec = model.map_tile(tile);
    tally.equal(rec.pairs.size(), 1, "diamond: pairs");
    if (rec.pairs.size() == 1) begin
      tally.check(!rec.pairs[0].bubble, "diamond: searched pair");
      tally.equal(rec.pairs[0].paths.size(), 2, "diamond: two paths");
      tally.equal(rec.pairs[0].edit[0], 1, "diamond: edit distance rank 0");
      tally.equal(rec.pairs[0].edit[1], 0, "diamond: edit distance rank 1");
      tally.equal(rec.pairs[0].bridge, 1, "diamond: bridge");
    end
    tally.equal(rec.score, 640, "diamond: score");
    tally.equal(rec.item_count, 5, "diamond: items");
    check_path(rec, path, "diamond");
    check_own_cigar(model, tile, rec, "diamond");
    #1;
  endtask

  // Listed bubble with a zero-length allele, read with and without the GGG allele.
  task automatic test_empty_allele();
    hsl_bin_graph graph = new();
    hsl_bubble bubble;
    hsl_model model;
    int empty_path[$] = '{0, 2};
    int full_path[$] = '{0, 1, 2};
    int interior[$];
    for (int with_allele = 0; with_allele < 2; with_allele++) begin
      hsl_tile tile = new();
      hsl_record rec;
      if (with_allele == 0) begin
        void'(add_text_vertex(graph, "ACGTTGCAACGGTACCATGA"));
        void'(add_text_vertex(graph, "GGG"));
        void'(add_text_vertex(graph, "TTGACCGTAGGCATCAGTCA"));
        graph.add_edge(0, 1);
        graph.add_edge(0, 2);
        graph.add_edge(1, 2);
        bubble = graph.add_bubble(0, 2, 0);
        interior = '{1};
        bubble.add_path(interior);
        interior.delete();
        bubble.add_path(interior);
      end
      append_vertex(tile, graph, 0);
      if (with_allele == 1) append_vertex(tile, graph, 1);
      append_vertex(tile, graph, 2);
      tile.add_anchor(0, 10, 10, 10);
      tile.add_anchor(0, 20, 20, 10);
      tile.add_anchor(2, 10, 30 + 3 * with_allele, 10);
      tile.add_anchor(2, 20, 40 + 3 * with_allele, 10);
      model = new(new_params(), graph);
      rec = model.map_tile(tile);
      tally.equal(rec.pairs.size(), 1, "bubble: pairs");
      if (rec.pairs.size() == 1) begin
        tally.check(rec.pairs[0].bubble, "bubble: listed pair");
        tally.equal(rec.pairs[0].paths.size(), 2, "bubble: listed paths");
        tally.equal(rec.pairs[0].paths[0].distance, 3, "bubble: GGG allele distance");
        tally.equal(rec.pairs[0].paths[1].distance, 0, "bubble: empty allele distance");
        tally.equal(rec.pairs[0].bridge, 1 - with_allele, "bubble: bridge");
      end
      if (with_allele == 0) begin
        check_path(rec, empty_path, "empty allele");
        tally.equal(rec.item_count, 4, "empty allele: items");
      end else begin
        check_path(rec, full_path, "GGG allele");
        tally.equal(rec.item_count, 5, "GGG allele: items");
      end
      tally.equal(rec.penalty, 0, "bubble: penalty");
      check_own_cigar(model, tile, rec, "bubble");
    end
    #1;
  endtask

  // Bin 0 of the eight-unit partition: 0:5, 1:6, bubble 2:8 -> {3:8, 4:8} -> 5:8.
  //   The read takes allele 4 and has a substitution at base 0 of vertex 0.
  task automatic test_partition_bin();
    hsl_bin_graph graph = new();
    hsl_bubble bubble;
    hsl_tile tile = new();
    hsl_model model;
    hsl_record rec;
    int interior[$];
    int path[$] = '{0, 1, 2, 4, 5};
    void'(add_text_vertex(graph, "ACGTA"));
    void'(add_text_vertex(graph, "CCGATG"));
    void'(add_text_vertex(graph, "TTAGCAGC"));
    void'(add_text_vertex(graph, "GATTACAG"));
    void'(add_text_vertex(graph, "CCCTGAAT"));
    void'(add_text_vertex(graph, "AGGTCTCA"));
    graph.add_edge(0, 1);
    graph.add_edge(1, 2);
    graph.add_edge(2, 3);
    graph.add_edge(2, 4);
    graph.add_edge(3, 5);
    graph.add_edge(4, 5);
    bubble = graph.add_bubble(2, 5, 0);
    interior = '{3};
    bubble.add_path(interior);
    interior = '{4};
    bubble.add_path(interior);
    foreach (path[n]) append_vertex(tile, graph, path[n]);
    tile.query[0] = 3;
    tile.add_anchor(0, 5, 5, 4);
    tile.add_anchor(1, 6, 11, 6);
    tile.add_anchor(2, 8, 19, 8);
    tile.add_anchor(4, 8, 27, 8);
    tile.add_anchor(5, 8, 35, 8);
    model = new(new_params(), graph);
    rec = model.map_tile(tile);
    tally.equal(tile.query.size(), 35, "partition: read length");
    tally.equal(rec.score, 16 * (4 + 6 + 8 + 8 + 8), "partition: score");
    tally.equal(rec.query_start, 1, "partition: query start");
    tally.equal(rec.ref_start, 1, "partition: ref start");
    tally.equal(rec.ref_end, 8, "partition: ref end");
    tally.equal(rec.item_count, 5, "partition: items");
    tally.equal(rec.mapq, 60, "partition: mapq");
    check_path(rec, path, "partition");
    check_own_cigar(model, tile, rec, "partition");
    foreach (rec.pairs[n])
      if (rec.pairs[n].bubble) tally.equal(rec.pairs[n].bridge, 1, "partition: bubble bridge");
    #1;
  endtask

  // Three-path bubble: S0 0, V1..V8 1..8, sink 9, then 10 -> {11, 12} -> 13 -> {14, 15} -> 16.
  task automatic test_three_path_bubble();
    hsl_random random = new(seed + 3);
    hsl_bin_graph graph = new();
    hsl_bubble bubble;
    hsl_tile tile = new();
    hsl_model model;
    hsl_job_params params = new_params();
    hsl_record rec;
    int lengths[17] = '{40, 25, 25, 20, 20, 20, 60, 60, 60, 40, 50, 1, 1, 50, 1, 1, 50};
    int interior[$];
    int haplotype[$] = '{0, 6, 7, 8, 9, 10, 11, 13, 15, 16};
    int bubble_pairs = 0;
    int two_path_pairs = 0;
    foreach (lengths[v]) begin
      byte unsigned bases[$];
      random.bases(lengths[v], bases);
      void'(graph.add_vertex(bases));
    end
    graph.vertices[11].bases[0] = 0;
    graph.vertices[12].bases[0] = 1;
    graph.vertices[14].bases[0] = 2;
    graph.vertices[15].bases[0] = 3;
    graph.add_edge(0, 1);
    graph.add_edge(0, 3);
    graph.add_edge(0, 6);
    graph.add_edge(1, 2);
    graph.add_edge(2, 9);
    graph.add_edge(3, 4);
    graph.add_edge(4, 5);
    graph.add_edge(5, 9);
    graph.add_edge(6, 7);
    graph.add_edge(7, 8);
    graph.add_edge(8, 9);
    graph.add_edge(9, 10);
    graph.add_edge(10, 11);
    graph.add_edge(10, 12);
    graph.add_edge(11, 13);
    graph.add_edge(12, 13);
    graph.add_edge(13, 14);
    graph.add_edge(13, 15);
    graph.add_edge(14, 16);
    graph.add_edge(15, 16);
    bubble = graph.add_bubble(0, 9, 0);
    interior = '{1, 2};
    bubble.add_path(interior);
    interior = '{3, 4, 5};
    bubble.add_path(interior);
    interior = '{6, 7, 8};
    bubble.add_path(interior);

    // read along S3 with a substitution every 5 bases inside V6 to V8
    foreach (haplotype[n]) begin
      int start = tile.query.size();
      append_vertex(tile, graph, haplotype[n]);
      if (haplotype[n] >= 6 && haplotype[n] <= 8)
        for (int b = start + 2; b < tile.query.size(); b += 5) tile.query[b] = (tile.query[b] + 1) & 3;
    end
    tally.equal(tile.query.size(), 412, "three-path: read length");
    tile.add_anchor(0, 20, 20, 20);
    tile.add_anchor(0, 40, 40, 20);
    tile.add_anchor(9, 20, 240, 20);
    tile.add_anchor(9, 40, 260, 20);
    tile.add_anchor(10, 25, 285, 25);
    tile.add_anchor(10, 50, 310, 25);
    tile.add_anchor(13, 25, 336, 25);
    tile.add_anchor(13, 50, 361, 25);
    tile.add_anchor(16, 25, 387, 25);
    tile.add_anchor(16, 50, 412, 25);
    model = new(params, graph);
    rec = model.map_tile(tile);
    foreach (rec.pairs[n]) begin
      hsl_pair pair = rec.pairs[n];
      if (pair.bubble) begin
        bubble_pairs++;
        tally.equal(pair.paths.size(), 3, "three-path: listed paths");
        tally.equal(pair.bridge, 2, "three-path: S3 is the bridge");
        tally.equal(graph.bubbles[pair.bubble_index].first_row, 0, "three-path: first row");
        tally.equal(pair.edit[2], 36, "three-path: edit distance of S3");
      end
      if (rec.chains[pair.a].vertex == 10 && rec.chains[pair.b].vertex == 13 ||
          rec.chains[pair.a].vertex == 13 && rec.chains[pair.b].vertex == 16) begin
        two_path_pairs++;
        tally.equal(pair.paths.size(), 2, "three-path: diamond paths");
      end
    end
    tally.equal(bubble_pairs, 1, "three-path: one bubble pair");
    tally.equal(two_path_pairs, 2, "three-path: two diamond pairs");
    check_path(rec, haplotype, "three-path");
    check_own_cigar(model, tile, rec, "three-path");
    #1;
  endtask

  // Score filter drops every chain: unmapped record.
  task automatic test_unmapped();
    hsl_bin_graph graph = new();
    hsl_tile tile = new();
    hsl_job_params params = new_params();
    hsl_model model;
    hsl_record rec;
    void'(add_text_vertex(graph, "ACGTTGCAACGGTACCATGA"));
    append_vertex(tile, graph, 0);
    tile.add_anchor(0, 10, 10, 10);
    params.min_score = 161;
    model = new(params, graph);
    rec = model.map_tile(tile);
    tally.check(rec.flags[FLAG_UNMAPPED], "unmapped flag");
    tally.equal(rec.path.size(), 0, "unmapped: no path");
    tally.equal(rec.cigar.size(), 0, "unmapped: no CIGAR");
    tally.equal(rec.mapq, 0, "unmapped: mapq");
    params.min_score = 160;
    rec = model.map_tile(tile);
    tally.check(!rec.flags[FLAG_UNMAPPED], "score equal to the minimum is kept");
    #1;
  endtask

  // Capacity bound and traffic equation on small numbers.
  //   IR need for 100 anchors with rho 64 and 32: 800 + ((2048 + 2048) * 100 + 255) >> 8 = 2400
  task automatic test_capacity_traffic();
    hsl_bin_graph graph = new();
    hsl_tile tile = new();
    hsl_job_params params = new_params();
    hsl_model model;
    hsl_tile tiles[$];
    hsl_record records[$];
    hsl_record rec = new();
    hsl_traffic traffic;
    hsl_cigar_run run = new(OP_EQ, 10);
    params.rho_c = 64;
    params.rho_p = 32;
    model = new(params, graph);
    repeat (100) tile.add_anchor(0, 1, 1, 1);
    repeat (300) tile.query.push_back(0);
    tally.check(model.capacity_ok(tile, 1, 1, 1, 1, 2400, 2400), "fits exactly");
    tally.check(!model.capacity_ok(tile, 1, 1, 1, 1, 2399, 10), "IR half one byte short");
    tally.check(!model.capacity_ok(tile, 1, 1, 1, 1, 2400, 2401), "bin image too large");
    tally.check(!model.capacity_ok(tile, 1, 2, 2, 2, 1599, 10), "anchor half too small");
    repeat (200) tile.query.push_back(0);
    tally.check(!model.capacity_ok(tile, 10, 10, 1, 10, 127, 10), "query 500 bases needs 128 B");
    tiles.push_back(tile);
    rec.path = '{0, 1, 2};
    rec.cigar.push_back(run);
    records.push_back(rec);
    traffic = hsl_model::traffic(tiles, records, 4096);
    tally.equal(traffic.anchor_bytes, 1600, "anchor term");
    tally.equal(traffic.record_bytes, 96, "record term, 64 + 12 + 4 padded");
    tally.equal(traffic.query_bytes, 128, "query term");
    tally.equal(traffic.equation(), 1600 + 4096 + 96, "equation");
    #1;
  endtask

  // Anchor order by vertex, then r_end, then q_end.
  task automatic test_anchor_order();
    hsl_tile tile = new();
    tally.check(hsl_model::anchors_in_order(tile), "no anchor");
    tile.add_anchor(1, 10, 40, 8);
    tile.add_anchor(1, 10, 40, 8);
    tile.add_anchor(1, 12, 30, 8);
    tile.add_anchor(2, 5, 20, 8);
    tally.check(hsl_model::anchors_in_order(tile), "equal keys and rising keys");
    tile.add_anchor(2, 5, 19, 8);
    tally.check(!hsl_model::anchors_in_order(tile), "q_end falls on the same r_end");
    tile.anchors[4].q_end = 21;
    tile.anchors[4].r_end = 4;
    tally.check(!hsl_model::anchors_in_order(tile), "r_end falls on the same vertex");
    tile.anchors[4].r_end = 5;
    tile.add_anchor(1, 50, 90, 8);
    tally.check(!hsl_model::anchors_in_order(tile), "vertex falls");
    #1;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    test_mapq();
    test_line();
    test_diamond();
    test_empty_allele();
    test_partition_bin();
    test_three_path_bubble();
    test_unmapped();
    test_capacity_traffic();
    test_anchor_order();
    tally.finish();
  end
endmodule

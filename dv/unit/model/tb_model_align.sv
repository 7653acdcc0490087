// Self-test of the model's Gotoh DP, edit distance, wavefront words and CIGAR checker.
module tb_model_align;
  import hsl_model_pkg::*;
  import hsl_model_test_pkg::*;

  hsl_check tally = new("tb_model_align");
  int unsigned seed = 1;

  // WATCHDOG
  initial begin
    #100000;
    $error("tb_model_align: watchdog");
    $finish;
  end

  function automatic hsl_model new_model(int x, int o1, int e1, int o2, int e2);
    hsl_job_params params = new();
    hsl_bin_graph graph = new();
    hsl_model model;
    params.x = x;
    params.o1 = o1;
    params.e1 = e1;
    params.o2 = o2;
    params.e2 = e2;
    model = new(params, graph);
    return model;
  endfunction

  function automatic hsl_cigar_run make_run(int op, longint len);
    hsl_cigar_run run = new(op, len);
    return run;
  endfunction

  task automatic test_edit_distance();
    byte unsigned a[$];
    byte unsigned b[$];
    text_bases("ACGT", a);
    text_bases("AGT", b);
    tally.equal(hsl_model::edit_distance(a, b), 1, "ACGT AGT");
    text_bases("", a);
    text_bases("ACG", b);
    tally.equal(hsl_model::edit_distance(a, b), 3, "empty ACG");
    text_bases("AAAA", a);
    text_bases("TTTT", b);
    tally.equal(hsl_model::edit_distance(a, b), 4, "AAAA TTTT");
    text_bases("ACGTAC", a);
    text_bases("CGTACG", b);
    tally.equal(hsl_model::edit_distance(a, b), 2, "shifted by one");
    text_bases("GATTACA", a);
    text_bases("GCATGCT", b);
    tally.equal(hsl_model::edit_distance(a, b), 4, "GATTACA GCATGCT");
    #1;
  endtask

  // Gotoh against hand values and against every alignment of tiny strings.
  task automatic test_gotoh();
    hsl_random random = new(seed);
    hsl_model model = new_model(4, 6, 2, 24, 1);
    byte unsigned q[$];
    byte unsigned p[$];

    // one mismatch 4, a gap of 3 costs min(6 + 6, 24 + 3) = 12, a gap of 20 costs 44
    text_bases("ACGTACGT", q);
    text_bases("ACGAACGT", p);
    tally.equal(model.gotoh(q, p), 4, "one mismatch");
    text_bases("ACGTACGT", q);
    text_bases("ACGTA", p);
    tally.equal(model.gotoh(q, p), 12, "gap of 3");
    q.delete();
    text_bases("", p);
    for (int n = 0; n < 20; n++) q.push_back(0);
    tally.equal(model.gotoh(q, p), 44, "gap of 20 on the second piece");
    tally.equal(model.gotoh(p, p), 0, "both empty");

    for (int round = 0; round < 300; round++) begin
      hsl_brute_aligner brute;
      model.params.x = 1 + random.below(6);
      model.params.o1 = random.below(5);
      model.params.e1 = 1 + random.below(4);
      model.params.o2 = random.below(10);
      model.params.e2 = 1 + random.below(2);
      brute = new(model.params);
      random.bases(random.below(6), q);
      random.bases(random.below(6), p);
      tally.equal(model.gotoh(q, p), brute.align(q, p), $sformatf("round %0d Gotoh", round));
    end
    #1;
  endtask

  // Word counts worked by hand for unit-like penalties (x 1, o 0, e 1).
  //   M at s spans 2s+1 diagonals, the gap components 2s-1 from s = 1.
  //   M over 0..20: 6*1 + 6*2 + 6*3 + 3*4 = 48 words.
  //   M over 0..35: 126 words, over 0..36: 133 words.
  task automatic test_words();
    hsl_model model = new_model(1, 0, 1, 0, 1);
    longint words[5];
    model.wavefront_words(0, words);
    tally.equal(words[0], 1, "score 0 M words");
    tally.equal(words[1], 0, "score 0 I1 words");
    model.wavefront_words(2, words);
    tally.equal(words[0], 3, "score 2 M words");
    tally.equal(words[1], 2, "score 2 I1 words");
    tally.equal(words[4], 2, "score 2 D2 words");
    model.wavefront_words(20, words);
    tally.equal(words[0], 48, "score 20 M words");
    model.wavefront_words(35, words);
    tally.equal(words[0], 126, "score 35 M words");
    tally.equal(words[1], 120, "score 35 I1 words");
    model.wavefront_words(36, words);
    tally.equal(words[0], 133, "score 36 M words");

    // x 4, o1 6, e1 2: only even scores exist, I1 first at 8 = o1 + e1
    model = new_model(4, 6, 2, 24, 1);
    model.wavefront_words(8, words);
    tally.equal(words[0], 3, "M at 0, 4 and 8");
    tally.equal(words[1], 1, "I1 at 8");
    tally.equal(words[3], 0, "I2 not yet");
    #1;
  endtask

  // Overflow by words and by length.
  task automatic test_overflow();
    hsl_model model = new_model(1, 0, 1, 0, 1);
    hsl_tile tile = new();
    hsl_item item = new();
    hsl_cigar_run runs[$];
    for (int n = 0; n < 36; n++) tile.query.push_back(0);
    item.q_start = 0;
    item.q_len = 35;
    repeat (35) item.path_seq.push_back(1);
    model.align_item(item, tile.query, runs);
    tally.check(!item.overflow, "35 mismatches fit");
    tally.equal(item.penalty, 35, "35 mismatches");
    item.q_len = 36;
    item.path_seq.push_back(1);
    model.align_item(item, tile.query, runs);
    tally.check(item.overflow, "36 mismatches overflow");
    tally.equal(item.penalty, 36 + 36, "overflow costs the two gaps");
    tally.equal(runs.size(), 2, "overflow runs");
    if (runs.size() == 2) begin
      tally.check(runs[0].op == OP_I && runs[0].len == 36, "I run");
      tally.check(runs[1].op == OP_D && runs[1].len == 36, "D run");
    end

    // longer than 2,048 bases overflows whatever the score
    tile.query.delete();
    for (int n = 0; n < 2049; n++) tile.query.push_back(2);
    item.q_len = 2049;
    item.path_seq.delete();
    model.align_item(item, tile.query, runs);
    tally.check(item.overflow, "long item overflows");
    tally.equal(runs.size(), 1, "empty D run left out");
    #1;
  endtask

  // A record with two items, checked with the model's own runs and with bad run lists.
  task automatic test_cigar_check();
    hsl_model model = new_model(4, 6, 2, 24, 1);
    hsl_record rec = new();
    hsl_item first = new();
    hsl_item second = new();
    byte unsigned query[$];
    hsl_cigar_run runs[$];
    hsl_cigar_run bad[$];
    longint penalty;
    string error;

    // query GG ACGT AC TT, items [2, 6) vs ACGA and [6, 8) vs ACC, soft clips 2 and 2
    text_bases("GGACGTACTT", query);
    first.q_start = 2;
    first.q_len = 4;
    text_bases("ACGA", first.path_seq);
    second.q_start = 6;
    second.q_len = 2;
    text_bases("ACC", second.path_seq);
    first.penalty = 4;
    second.penalty = 8;  // deletion of one base, gap of 1 costs min(6 + 2, 24 + 1)
    rec.items.push_back(first);
    rec.items.push_back(second);
    rec.query_start = 2;
    rec.query_end = 8;
    text_bases("ACGAACC", rec.path_seq);

    runs.push_back(make_run(OP_S, 2));
    runs.push_back(make_run(OP_EQ, 3));
    runs.push_back(make_run(OP_X, 1));
    runs.push_back(make_run(OP_EQ, 2));
    runs.push_back(make_run(OP_D, 1));
    runs.push_back(make_run(OP_S, 2));
    error = model.check_cigar(runs, query, rec, penalty);
    tally.check(error == "", {"good CIGAR rejected: ", error});
    tally.equal(penalty, 12, "CIGAR penalty");

    // a suboptimal but consistent second item: I then two D costs more than 8
    bad.push_back(make_run(OP_S, 2));
    bad.push_back(make_run(OP_EQ, 3));
    bad.push_back(make_run(OP_X, 1));
    bad.push_back(make_run(OP_I, 2));
    bad.push_back(make_run(OP_D, 3));
    bad.push_back(make_run(OP_S, 2));
    error = model.check_cigar(bad, query, rec, penalty);
    tally.check(error != "", "suboptimal item accepted");

    // one base short of the path
    bad.delete();
    bad.push_back(make_run(OP_S, 2));
    bad.push_back(make_run(OP_EQ, 3));
    bad.push_back(make_run(OP_X, 1));
    bad.push_back(make_run(OP_EQ, 2));
    bad.push_back(make_run(OP_S, 2));
    error = model.check_cigar(bad, query, rec, penalty);
    tally.check(error != "", "short path accepted");

    // = over a mismatch
    bad.delete();
    bad.push_back(make_run(OP_S, 2));
    bad.push_back(make_run(OP_EQ, 4));
    bad.push_back(make_run(OP_EQ, 2));
    bad.push_back(make_run(OP_D, 1));
    bad.push_back(make_run(OP_S, 2));
    error = model.check_cigar(bad, query, rec, penalty);
    tally.check(error != "", "wrong = accepted");

    // the alignment must pass through the item boundary: X then I across it is refused
    bad.delete();
    bad.push_back(make_run(OP_S, 2));
    bad.push_back(make_run(OP_EQ, 3));
    bad.push_back(make_run(OP_D, 1));
    bad.push_back(make_run(OP_I, 1));
    bad.push_back(make_run(OP_EQ, 2));
    bad.push_back(make_run(OP_D, 1));
    bad.push_back(make_run(OP_S, 2));
    error = model.check_cigar(bad, query, rec, penalty);
    tally.check(error != "", "misplaced item boundary accepted");
    #1;
  endtask

  // Merged runs across an item boundary are split before gaps are costed.
  task automatic test_merged_gap();
    hsl_model model = new_model(4, 6, 2, 24, 1);
    hsl_record rec = new();
    hsl_item first = new();
    hsl_item second = new();
    byte unsigned query[$];
    hsl_cigar_run runs[$];
    longint penalty;
    string error;
    // item 1: A vs AC (one deletion, 8), item 2: empty vs GG (gap of 2, 10)
    text_bases("A", query);
    first.q_start = 0;
    first.q_len = 1;
    text_bases("AC", first.path_seq);
    first.penalty = 8;
    second.q_start = 1;
    second.q_len = 0;
    text_bases("GG", second.path_seq);
    second.penalty = 10;
    rec.items.push_back(first);
    rec.items.push_back(second);
    rec.query_start = 0;
    rec.query_end = 1;
    text_bases("ACGG", rec.path_seq);
    runs.push_back(make_run(OP_EQ, 1));
    runs.push_back(make_run(OP_D, 3));
    error = model.check_cigar(runs, query, rec, penalty);
    tally.check(error == "", {"merged CIGAR rejected: ", error});
    tally.equal(penalty, 18, "merged D run costed per item");
    #1;
  endtask

  // Random items: the model's own traceback passes its own checker.
  task automatic test_traceback();
    hsl_random random = new(seed + 7);
    int overflowed = 0;
    for (int round = 0; round < 200; round++) begin
      hsl_model model = new_model(1 + random.below(6), random.below(8), 1 + random.below(3),
                                  random.below(20), 1);
      hsl_record rec = new();
      hsl_item item = new();
      hsl_cigar_run runs[$];
      byte unsigned query[$];
      longint penalty;
      string error;
      random.bases(random.below(30), query);
      item.q_start = 0;
      item.q_len = query.size();
      random.bases(random.below(30), item.path_seq);
      model.align_item(item, query, runs);
      if (item.q_len == 0 && item.path_seq.size() == 0) continue;
      rec.items.push_back(item);
      rec.query_start = 0;
      rec.query_end = query.size();
      rec.path_seq = item.path_seq;
      error = model.check_cigar(runs, query, rec, penalty);
      tally.check(error == "", $sformatf("round %0d: %s", round, error));
      if (item.overflow)
        tally.equal(penalty, model.gap_cost(query.size()) + model.gap_cost(item.path_seq.size()),
                    $sformatf("round %0d overflow penalty", round));
      else
        tally.equal(penalty, model.gotoh(query, item.path_seq), $sformatf("round %0d penalty", round));
      overflowed += item.overflow;
    end
    $display("tb_model_align: %0d of 200 random items overflowed", overflowed);
    #1;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    test_edit_distance();
    test_gotoh();
    test_words();
    test_overflow();
    test_cigar_check();
    test_merged_gap();
    test_traceback();
    tally.finish();
  end
endmodule

// Self-test of the model's chaining score and linear chaining.
module tb_model_lc;
  import hsl_model_pkg::*;
  import hsl_model_test_pkg::*;

  hsl_check tally = new("tb_model_lc");
  int unsigned seed = 1;

  // Table values as written in the algorithm specification.
  int table_exact[64] = '{0, 0, 1, 1, 1, 2, 2, 2, 3, 3, 3, 4, 4, 4, 5, 5,
                          5, 5, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8, 8, 9, 9, 9,
                          9, 10, 10, 10, 10, 11, 11, 11, 11, 11, 12, 12, 12, 12, 13, 13,
                          13, 13, 13, 14, 14, 14, 14, 14, 15, 15, 15, 15, 15, 15, 16, 16};
  int table_mid[64] = '{0, 1, 1, 1, 2, 2, 2, 3, 3, 3, 4, 4, 4, 4, 5, 5,
                        5, 6, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8, 9, 9, 9, 9,
                        9, 10, 10, 10, 10, 11, 11, 11, 11, 12, 12, 12, 12, 12, 13, 13,
                        13, 13, 13, 14, 14, 14, 14, 14, 15, 15, 15, 15, 15, 16, 16, 16};

  // WATCHDOG
  initial begin
    #100000;
    $error("tb_model_lc: watchdog");
    $finish;
  end

  function automatic hsl_model new_model(int rows);
    hsl_job_params params = new();
    hsl_bin_graph graph = new();
    hsl_model model;
    params.gamma = 'h0400;
    params.max_gap = 5000;
    params.rows = rows;
    model = new(params, graph);
    return model;
  endfunction

  task automatic test_table();
    for (int m = 0; m < 64; m++) begin
      tally.equal(hsl_model::log2_table(3, m), table_exact[m], $sformatf("F exact m=%0d", m));
      tally.equal(hsl_model::log2_table(9, m), table_mid[m], $sformatf("F midpoint m=%0d", m));
    end
    tally.equal(hsl_model::log2_q4(1), 0, "L(1)");
    tally.equal(hsl_model::log2_q4(2), 16, "L(2)");
    tally.equal(hsl_model::log2_q4(7), 45, "L(7)");
    tally.equal(hsl_model::log2_q4(128), 112, "L(128)");
    // 200 = 1.1001000b: e 7, m 36 truncated, midpoint table
    tally.equal(hsl_model::log2_q4(200), 16 * 7 + table_mid[36], "L(200)");
    tally.equal(hsl_model::log2_q4(65536), 256, "L(65536)");
    #1;
  endtask

  // Three anchors on one vertex, gamma 0.25, worked by hand.
  //   a1 from a0: dr 20 dq 21 d 1, P4 = (1024 + 16*128 + 128) >> 8 = 12, s = 240 - 12 = 228
  //   a2 from a1: dr 30 dq 24 d 6, L(7) = 45, P4 = (6144 + 5760 + 128) >> 8 = 47, s = 193
  //   a2 from a0: dr 50 dq 45 d 5, L(6) = 41, P4 = (5120 + 5248 + 128) >> 8 = 41, s = 199
  task automatic test_three_anchors();
    hsl_model model = new_model(16);
    hsl_tile tile = new();
    hsl_anchor_result results[$];
    hsl_chain chains[$];
    bit valid;
    tile.add_anchor(0, 20, 15, 15);
    tile.add_anchor(0, 40, 36, 15);
    tile.add_anchor(0, 70, 60, 15);
    tally.equal(model.lc_score(tile.anchors[0], tile.anchors[1], valid), 228, "s(0->1)");
    tally.equal(model.lc_score(tile.anchors[1], tile.anchors[2], valid), 193, "s(1->2)");
    tally.equal(model.lc_score(tile.anchors[0], tile.anchors[2], valid), 199, "s(0->2)");
    model.linear_chain(tile, results);
    tally.equal(results[0].f, 240, "f0");
    tally.equal(results[0].pred, -1, "pred0");
    tally.equal(results[1].f, 468, "f1");
    tally.equal(results[1].pred, 0, "pred1");
    tally.equal(results[2].f, 661, "f2");
    tally.equal(results[2].pred, 1, "pred2");
    tally.equal(results[2].count, 3, "count2");
    tally.equal(results[2].q_start, 0, "q_start2");
    tally.equal(results[2].r_start, 5, "r_start2");
    model.local_chains(tile, results, chains);
    tally.equal(chains.size(), 1, "chain count");
    tally.equal(chains[0].score, 661, "chain score");
    tally.equal(chains[0].end_anchor, 2, "chain end");
    tally.equal(chains[0].q_end, 60, "chain q_end");
    tally.equal(chains[0].r_end, 70, "chain r_end");
    #1;
  endtask

  // Validity: other vertex, dr or dq not positive, gap above G.
  task automatic test_validity();
    hsl_model model = new_model(16);
    hsl_anchor j = new(3, 100, 100, 10);
    hsl_anchor i;
    bit valid;
    i = new(4, 120, 120, 10);
    void'(model.lc_score(j, i, valid));
    tally.check(!valid, "other vertex is invalid");
    i = new(3, 100, 120, 10);
    void'(model.lc_score(j, i, valid));
    tally.check(!valid, "dr 0 is invalid");
    i = new(3, 120, 90, 10);
    void'(model.lc_score(j, i, valid));
    tally.check(!valid, "dq negative is invalid");
    i = new(3, 100 + 5001, 100 + 5001, 10);
    void'(model.lc_score(j, i, valid));
    tally.check(!valid, "gap above G is invalid");
    i = new(3, 100 + 5000, 100 + 5000, 10);
    void'(model.lc_score(j, i, valid));
    tally.check(valid, "gap equal to G is valid");
    #1;
  endtask

  // Equal candidates: the start score and the nearer predecessor win ties.
  task automatic test_ties();
    hsl_model model = new_model(16);
    hsl_tile tile = new();
    hsl_anchor_result results[$];

    // a0 and a1 cannot chain (dq < 0), and both reach a2 with dr, dq = (12, 10) and (10, 12)
    tile.add_anchor(0, 10, 20, 5);
    tile.add_anchor(0, 12, 18, 5);
    tile.add_anchor(0, 22, 30, 5);
    model.linear_chain(tile, results);
    tally.equal(results[1].pred, -1, "a1 has no predecessor");
    tally.equal(results[1].f, 80, "f1");
    tally.equal(results[2].pred, 1, "nearer predecessor wins the tie");

    // a1 from a0: reward 1, d 0, sum 16 + 16 = 32 equals the start score of span 2
    tile = new();
    tile.add_anchor(0, 10, 10, 1);
    tile.add_anchor(0, 11, 11, 2);
    model.linear_chain(tile, results);
    tally.equal(results[1].f, 32, "f1 start tie");
    tally.equal(results[1].pred, -1, "start score wins the tie");

    // s = 16 - ((1024 + 2048 + 128) >> 8) = 4, so 16 + 4 = 20 beats the start score 16
    tile = new();
    tile.add_anchor(0, 10, 10, 1);
    tile.add_anchor(0, 11, 12, 1);
    model.linear_chain(tile, results);
    tally.equal(results[1].f, 20, "small transition beats start");

    // d 4: L(5) = 32 + F(2, 16) = 37, P4 = (4096 + 4736 + 128) >> 8 = 35, s = 48 - 35 = 13
    tile = new();
    tile.add_anchor(0, 10, 10, 3);
    tile.add_anchor(0, 13, 17, 3);
    model.linear_chain(tile, results);
    tally.equal(results[1].f, 61, "worked d 4 case");
    #1;
  endtask

  // Far predecessors in the small build (W 48) are scored like near ones.
  task automatic test_lookback();
    hsl_model model = new_model(4);
    hsl_tile tile = new();
    hsl_anchor_result results[$];

    // anchor 0 is strong and valid for anchor 61, anchors 1 to 60 are weak
    tile.add_anchor(0, 200, 1000, 200);
    for (int n = 1; n <= 60; n++) tile.add_anchor(0, 200 + n, 10 + n, 1);
    tile.add_anchor(0, 400, 1100, 20);
    model.linear_chain(tile, results);
    tally.equal(results[61].pred, 0, "far predecessor found");

    // Anchors 1 to 60 now score higher and are invalid for anchor 61 (dq < 0), which a
    // range maximum would return in place of anchor 0.
    //   61 from 0: dr 200 dq 100 d 100, L(101) = 96 + 11, P4 = (102400 + 13696 + 128) >> 8 = 454
    tile = new();
    tile.add_anchor(0, 200, 1000, 200);
    tile.add_anchor(0, 201, 2000, 201);
    for (int n = 2; n <= 60; n++) tile.add_anchor(0, 200 + n, 2000 + n, 1);
    tile.add_anchor(0, 400, 1100, 20);
    model.linear_chain(tile, results);
    tally.equal(results[61].pred, 0, "valid predecessor behind a stronger invalid one");
    tally.equal(results[61].f, 3200 + 320 - 454, "score through the far predecessor");

    // Two far predecessors give the same sum and the larger index wins.
    //   0 -> 62: dr 200 dq 190 d 10, 1 -> 62: dr 190 dq 200 d 10
    //   L(11) = 48 + 7, P4 = (10240 + 7040 + 128) >> 8 = 68, f = 800 + 800 - 68
    tile = new();
    tile.add_anchor(0, 100, 110, 50);
    tile.add_anchor(0, 110, 100, 50);
    for (int n = 0; n < 60; n++) tile.add_anchor(0, 111 + n, 5, 1);
    tile.add_anchor(0, 300, 300, 50);
    model.linear_chain(tile, results);
    tally.equal(results[62].pred, 1, "larger index wins a tie between far predecessors");
    tally.equal(results[62].f, 1532, "score of the tie");

    // Anchor 0 would give 816 but is 1,025 back, so anchor 1 wins with 816 - P4(1) = 804.
    tile = new();
    tile.add_anchor(0, 1, 1, 1);
    for (int n = 0; n < 1024; n++) tile.add_anchor(0, 2 + n, 1, 1);
    tile.add_anchor(0, 2000, 2000, 50);
    tile.add_anchor(0, 2100, 2100, 50);
    model.linear_chain(tile, results);
    tally.equal(results[1025].pred, 1, "lookback ends 1,024 anchors back");
    tally.equal(results[1025].f, 804, "score from the oldest anchor of the lookback");
    tally.equal(results[1026].pred, 1025, "nearest predecessor");
    #1;
  endtask

  // Every transition within one table step of double precision.
  task automatic test_bound();
    hsl_random random = new(seed);
    hsl_model model = new_model(16);
    real worst = 0.0;
    for (int n = 0; n < 20000; n++) begin
      hsl_anchor j;
      hsl_anchor i;
      longint s;
      real error;
      bit valid;
      model.params.gamma = random.below(65536);
      j = new(0, random.below(30000), random.below(30000), 1 + random.below(255));
      i = new(0, j.r_end + 1 + random.below(n % 3 == 0 ? 65535 : 200),
              j.q_end + 1 + random.below(n % 5 == 0 ? 65535 : 200), 1 + random.below(255));
      model.params.max_gap = 65535;
      s = model.lc_score(j, i, valid);
      if (!valid) continue;
      error = real'(s) / 16.0 - model.lc_score_real(j, i);
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      tally.check(error <= 0.0525, $sformatf("error %f above the bound", error));
    end
    $display("tb_model_lc: largest transition error %f", worst);
    #1;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    test_table();
    test_three_anchors();
    test_validity();
    test_ties();
    test_lookback();
    test_bound();
    tally.finish();
  end
endmodule

// Random update and query streams through hsl_rmq against brute-force range maxima of the three keys.
`timescale 1ns / 1ps

interface hsl_rmq_if (
    input logic clk
);
  logic         rst_n;
  logic         clear;
  logic         upd_valid;
  logic [ 11:0] upd_index;
  logic [ 73:0] upd_key;
  logic         qry_valid;
  logic [ 11:0] qry_index;
  logic [ 11:0] qry_first;
  logic         res_valid;
  logic         res_found;
  logic [ 73:0] res_key;
endinterface

// One tile: anchor scores, the other two keys and the first index of each anchor's vertex.
class rmq_tile;
  rand int unsigned size_class;
  rand int unsigned score_levels;
  rand int unsigned run_mean;
  rand int unsigned upd_pct;
  rand int unsigned qry_pct;
  constraint c_shape {
    size_class inside {[0 : 2]};
    score_levels inside {1, 4, 64, 4096, 8388607};
    run_mean inside {[1 : 3000]};
    upd_pct inside {[40 : 100]};
    qry_pct inside {[40 : 100]};
  }

  int unsigned anchors;
  int          score  [];
  int          key_b  [];
  int          key_c  [];
  int          first  [];

  function void post_randomize();
    case (size_class)
      0: anchors = $urandom_range(200, 1);
      1: anchors = $urandom_range(1500, 201);
      default: anchors = $urandom_range(4096, 1501);
    endcase
    fill();
  endfunction

  function void fill();
    int vertex_left;
    int vertex_first;
    score = new[anchors];
    key_b = new[anchors];
    key_c = new[anchors];
    first = new[anchors];
    vertex_left = 0;
    vertex_first = 0;
    for (int i = 0; i < anchors; i++) begin
      if (vertex_left == 0) begin
        vertex_first = i;
        vertex_left  = 1 + $urandom_range(2 * run_mean);
      end
      vertex_left--;
      first[i] = vertex_first;
      score[i] = (score_levels == 1) ? 0 : $urandom_range(score_levels - 1);
      if (score_levels == 4) score[i] = score[i] * 16;
      key_b[i] = score[i] - 16 * $urandom_range((score_levels == 1) ? 0 : 65535);
      key_c[i] = score[i] - 16 * $urandom_range((score_levels == 1) ? 0 : 2000000);
      if (key_c[i] < -(1 << 24)) key_c[i] = -(1 << 24);
    end
  endfunction
endclass

// Brute-force reference of the range rule.
class rmq_model;
  int window;

  function new(int window);
    this.window = window;
  endfunction

  function void expect_result(rmq_tile tile, int index, output bit found, output int best,
                              output int best_b, output int best_c);
    int lo;
    int hi;
    lo = tile.first[index];
    if (index - 1024 > lo) lo = index - 1024;
    hi = index - window - 1;
    found = 0;
    best = -1;
    best_b = 0;
    best_c = 0;
    for (int j = lo; j <= hi; j++) begin
      if (!found || tile.score[j] > best) best = tile.score[j];
      if (!found || tile.key_b[j] > best_b) best_b = tile.key_b[j];
      if (!found || tile.key_c[j] > best_c) best_c = tile.key_c[j];
      found = 1;
    end
  endfunction
endclass

class rmq_expectation;
  int due;
  int index;
  bit found;
  int best;  // largest score in the range
  int best_b;
  int best_c;
endclass

class rmq_scoreboard;
  rmq_expectation pending    [$];
  rmq_tile        tile;
  int             errors          = 0;
  int             checked         = 0;
  int             found_count     = 0;

  function void check(int cycle, logic found, logic [73:0] key);
    rmq_expectation expected;
    if (pending.size() == 0) begin
      $display("FAIL: result in cycle %0d with no query pending", cycle);
      errors++;
      return;
    end
    expected = pending.pop_front();
    checked++;
    if (expected.due != cycle) begin
      $display("FAIL: query %0d answered in cycle %0d, due in %0d", expected.index, cycle,
               expected.due);
      errors++;
    end
    if (found !== expected.found || (expected.found && key !== {
            25'(expected.best_c), 25'(expected.best_b), 24'(expected.best)
        })) begin
      $display("FAIL: query %0d gave found %0b keys %0d %0d %0d, expected %0b %0d %0d %0d",
               expected.index, found, key[23:0], $signed(key[48:24]), $signed(key[73:49]),
               expected.found, expected.best, expected.best_b, expected.best_c);
      errors++;
    end
    if (expected.found) found_count++;
  endfunction
endclass

module tb_rmq #(
    parameter int WINDOW = 48
);
  localparam int LATENCY = 14;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_rmq_if rmq_if (.clk(clk));

  hsl_rmq #(
      .WINDOW(WINDOW)
  ) dut (
      .clk      (clk),
      .rst_n    (rmq_if.rst_n),
      .clear    (rmq_if.clear),
      .upd_valid(rmq_if.upd_valid),
      .upd_index(rmq_if.upd_index),
      .upd_key  (rmq_if.upd_key),
      .qry_valid(rmq_if.qry_valid),
      .qry_index(rmq_if.qry_index),
      .qry_first(rmq_if.qry_first),
      .res_valid(rmq_if.res_valid),
      .res_found(rmq_if.res_found),
      .res_key  (rmq_if.res_key)
  );

  rmq_model model;
  rmq_scoreboard scoreboard;
  int cycle = 0;
  int errors = 0;
  int tiles = 0;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // MONITOR
  always @(posedge clk) begin
    if (rmq_if.rst_n && rmq_if.res_valid) begin
      scoreboard.check(cycle, rmq_if.res_found, rmq_if.res_key);
    end
  end

  task automatic idle_inputs();
    rmq_if.clear     = 1'b0;
    rmq_if.upd_valid = 1'b0;
    rmq_if.qry_valid = 1'b0;
    rmq_if.upd_index = '0;
    rmq_if.upd_key   = '0;
    rmq_if.qry_index = '0;
    rmq_if.qry_first = '0;
  endtask

  task automatic apply_reset();
    rmq_if.rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    scoreboard.pending.delete();
    @(negedge clk);
    rmq_if.rst_n = 1'b1;
  endtask

  // Both streams follow linear chaining. A query for anchor i goes out only
  // once anchor i - WINDOW - 1 was updated in an earlier cycle, and anchor u
  // is updated at least LATENCY cycles after its own query.
  // A tile stops early after stop_after cycles when stop_after is positive.
  task automatic run_tile(rmq_tile tile, int stop_after);
    int updated;
    int queried;
    int updated_before;
    int start;
    int asked[$];
    rmq_expectation expected;
    scoreboard.tile = tile;
    @(negedge clk);
    rmq_if.clear = 1'b1;
    @(negedge clk);
    rmq_if.clear = 1'b0;
    updated = 0;
    queried = 0;
    start = cycle;
    while (updated < tile.anchors || queried < tile.anchors) begin
      if (stop_after > 0 && cycle - start >= stop_after) break;
      updated_before   = updated;
      rmq_if.upd_valid = 1'b0;
      rmq_if.qry_valid = 1'b0;
      if (updated < tile.anchors && updated < queried && asked[updated] <= cycle - LATENCY &&
          $urandom_range(
              99
          ) < tile.upd_pct) begin
        rmq_if.upd_valid = 1'b1;
        rmq_if.upd_index = 12'(updated);
        rmq_if.upd_key = {
          25'(tile.key_c[updated]), 25'(tile.key_b[updated]), 24'(tile.score[updated])
        };
        updated++;
      end
      if (queried < tile.anchors && queried - WINDOW - 1 < updated_before && $urandom_range(
              99
          ) < tile.qry_pct) begin
        rmq_if.qry_valid = 1'b1;
        rmq_if.qry_index = 12'(queried);
        rmq_if.qry_first = 12'(tile.first[queried]);
        asked.push_back(cycle);
        expected = new();
        expected.due = cycle + LATENCY;
        expected.index = queried;
        model.expect_result(tile, queried, expected.found, expected.best, expected.best_b,
                            expected.best_c);
        scoreboard.pending.push_back(expected);
        queried++;
      end
      @(negedge clk);
    end
    idle_inputs();
    repeat (LATENCY + 2) @(negedge clk);
    tiles++;
  endtask

  task automatic run_directed(int anchors, int vertex_run, int score_levels);
    rmq_tile tile;
    tile = new();
    tile.anchors = anchors;
    tile.score_levels = score_levels;
    tile.run_mean = vertex_run;
    tile.upd_pct = 100;
    tile.qry_pct = 100;
    tile.fill();
    for (int i = 0; i < anchors; i++) tile.first[i] = (i / vertex_run) * vertex_run;
    run_tile(tile, 0);
  endtask

  initial begin
    rmq_tile tile;
    model = new(WINDOW);
    scoreboard = new();
    tile = new();
    apply_reset();

    // DIRECTED
    run_directed(4096, 4096, 1);
    run_directed(4096, 4096, 8388607);
    run_directed(3000, 700, 4);
    run_directed(2100, 1, 64);
    run_directed(WINDOW + 3, WINDOW + 3, 4);

    // RANDOM
    repeat (12) begin
      if (!tile.randomize()) begin
        $display("FAIL: randomize");
        errors++;
      end
      run_tile(tile, 0);
    end

    // RESET UNDER TRAFFIC
    if (!tile.randomize()) errors++;
    tile.anchors = 3000;
    tile.fill();
    run_tile(tile, 500);
    apply_reset();
    if (!tile.randomize()) errors++;
    run_tile(tile, 0);

    errors += scoreboard.errors;
    if (scoreboard.pending.size() != 0 || scoreboard.checked < 10000 ||
        scoreboard.found_count < 1000) begin
      $display("FAIL: %0d pending, %0d checked, %0d found", scoreboard.pending.size(),
               scoreboard.checked, scoreboard.found_count);
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS: tb_rmq, %0d tiles, %0d queries, %0d found",
          tiles,
          scoreboard.checked,
          scoreboard.found_count
      );
    else $display("FAIL: tb_rmq with %0d errors", errors);
    $finish;
  end
endmodule

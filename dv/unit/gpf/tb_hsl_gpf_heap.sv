// Heap order, overflow drops and issue rates of hsl_gpf_heap against a sorted-queue model.
`timescale 1ns / 1ps

interface hsl_gpf_heap_if (
    input logic clk
);
  logic        rst_n;
  logic        clear;
  logic        req_valid;
  logic        req_ready;
  logic        req_extract;
  logic [47:0] req_key;
  logic [47:0] top_key;
  logic [ 8:0] occupancy;
  logic        empty;
  logic        full;
  logic        drop;
endinterface

// Reference priority queue: a plain list searched for its minimum.
class heap_model;
  longint unsigned keys    [$];
  int              capacity     = 256;

  function bit insert(longint unsigned key);
    if (keys.size() >= capacity) return 0;
    keys.push_back(key);
    return 1;
  endfunction

  function longint unsigned extract();
    int best = 0;
    longint unsigned key;
    foreach (keys[n]) if (keys[n] < keys[best]) best = n;
    key = keys[best];
    keys.delete(best);
    return key;
  endfunction
endclass

class heap_scoreboard;
  heap_model model = new();
  int errors = 0;
  int inserts = 0;
  int extracts = 0;
  int drops = 0;

  function void error(string text);
    $display("FAIL: %s", text);
    errors++;
  endfunction

  // Called for every accepted operation, before the edge applies it.
  function void accepted(bit extract, longint unsigned key, longint unsigned top, bit drop);
    if (extract) begin
      longint unsigned expected;
      if (model.keys.size() == 0) begin
        error("extract accepted on an empty model");
        return;
      end
      expected = model.extract();
      extracts++;
      if (top != expected) error($sformatf("extract gave %h, expected %h", top, expected));
    end else begin
      bit kept = model.insert(key);
      inserts++;
      if (!kept) drops++;
      if (drop == kept)
        error($sformatf("insert of %h: drop flag %0b, model kept %0b", key, drop, kept));
    end
  endfunction

  function void check_state(int occupancy, bit empty, bit full);
    if (occupancy != model.keys.size())
      error($sformatf("occupancy %0d, model holds %0d", occupancy, model.keys.size()));
    if (empty != (model.keys.size() == 0)) error("empty flag wrong");
    if (full != (model.keys.size() == 256)) error("full flag wrong");
  endfunction
endclass

// Offers one operation at a time and holds it until accepted.
class heap_driver;
  virtual hsl_gpf_heap_if vif;
  int unsigned extract_pct = 40;
  int unsigned idle_pct = 0;
  bit only_insert = 0;
  bit only_extract = 0;
  bit small_keys = 0;
  int target = -1;  // occupancy to settle at, or -1

  function new(virtual hsl_gpf_heap_if vif);
    this.vif = vif;
  endfunction

  function longint unsigned random_key();
    longint unsigned key = {$urandom(), $urandom()};
    // Narrow keys give many equal distances, so vertex and parent decide.
    if (small_keys) key = key & 48'h0003_0000_FFFF;
    return key & 48'hFFFF_FFFF_FFFF;
  endfunction

  function void drive(bit fire, int model_size);
    bit want_extract;
    if (vif.req_valid && !fire) return;
    if (target >= 0) begin
      vif.req_valid = (model_size != target);
      vif.req_extract = (model_size > target);
      vif.req_key = random_key();
      return;
    end
    if ($urandom_range(99) < idle_pct) begin
      vif.req_valid = 1'b0;
      return;
    end
    want_extract = only_extract || (!only_insert && ($urandom_range(99) < extract_pct));
    if (want_extract && model_size == 0) want_extract = 0;
    vif.req_valid   = 1'b1;
    vif.req_extract = want_extract;
    vif.req_key     = random_key();
  endfunction

  function void idle();
    vif.req_valid   = 1'b0;
    vif.req_extract = 1'b0;
    vif.req_key     = '0;
    vif.clear       = 1'b0;
  endfunction
endclass

module tb_hsl_gpf_heap;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RATE_OPS = 64;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_gpf_heap_if heap_if (.clk(clk));

  hsl_gpf_heap #(
      .KEY_W(48)
  ) dut (
      .clk         (clk),
      .rst_n       (heap_if.rst_n),
      .clear       (heap_if.clear),
      .req_valid   (heap_if.req_valid),
      .req_ready   (heap_if.req_ready),
      .req_extract (heap_if.req_extract),
      .req_key     (heap_if.req_key),
      .top_key     (heap_if.top_key),
      .second_key  (),
      .second_valid(),
      .occupancy   (heap_if.occupancy),
      .empty       (heap_if.empty),
      .full        (heap_if.full),
      .drop        (heap_if.drop)
  );

  heap_scoreboard scoreboard;
  heap_driver driver;
  int cycle = 0;
  bit fire;
  int held;
  int last_fire_cycle;
  int interval_errors;
  int intervals;
  int interval_target;
  bit measuring = 0;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic step();
    @(posedge clk);
    if (heap_if.rst_n && !heap_if.clear)
      scoreboard.check_state(int'(heap_if.occupancy), heap_if.empty, heap_if.full);
    fire = heap_if.rst_n && heap_if.req_valid && heap_if.req_ready;
    if (fire) begin
      held = scoreboard.model.keys.size();
      scoreboard.accepted(heap_if.req_extract, heap_if.req_key, heap_if.top_key, heap_if.drop);
      if (measuring) begin
        if (last_fire_cycle >= 0) begin
          if (cycle - last_fire_cycle != interval_target) interval_errors++;
          intervals++;
        end
        last_fire_cycle = cycle;
        if (held < 192) begin
          $display("FAIL: occupancy was %0d during a rate phase", held);
          scoreboard.errors++;
        end
      end
    end
    @(negedge clk);
    driver.drive(fire, scoreboard.model.keys.size());
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Lets a pending request complete, then offers nothing.
  task automatic quiet();
    driver.idle_pct = 100;
    while (heap_if.req_valid) step();
    driver.idle_pct = 0;
  endtask

  // Fills or drains to a target occupancy and leaves no request pending.
  task automatic level_to(int target);
    driver.target = target;
    while (scoreboard.model.keys.size() != target || heap_if.req_valid) step();
    driver.target = -1;
  endtask

  // Holds one kind of request high for RATE_OPS accepts and checks spacing.
  task automatic measure(bit extract, int target);
    quiet();
    driver.only_insert = !extract;
    driver.only_extract = extract;
    driver.idle_pct = 0;
    @(negedge clk);
    heap_if.req_valid = 1'b1;
    heap_if.req_extract = extract;
    heap_if.req_key = driver.random_key();
    last_fire_cycle = -1;
    intervals = 0;
    interval_errors = 0;
    interval_target = target;
    measuring = 1;
    while (intervals < RATE_OPS) step();
    measuring = 0;
    driver.only_insert = 0;
    driver.only_extract = 0;
    if (interval_errors != 0) begin
      $display("FAIL: %0d of %0d %s intervals differ from %0d cycles", interval_errors, intervals,
               extract ? "extract" : "insert", target);
      scoreboard.errors++;
    end else begin
      $display("rate: %0d %s intervals of %0d cycles at occupancy >= 192", intervals,
               extract ? "extract" : "insert", target);
    end
  endtask

  initial begin
    scoreboard = new();
    driver = new(heap_if);
    driver.idle();
    heap_if.rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    heap_if.rst_n = 1'b1;

    // Random traffic at several mixes
    driver.extract_pct = 30;
    run(3000);
    driver.extract_pct = 50;
    driver.idle_pct = 30;
    run(3000);
    driver.small_keys = 1;
    driver.idle_pct = 0;
    driver.extract_pct = 45;
    run(3000);
    driver.small_keys = 0;

    // Rates at full occupancy
    level_to(192);
    measure(0, 2);
    measure(1, 3);

    // Inserts into a full heap are dropped
    level_to(256);
    driver.only_insert = 1;
    run(40);
    driver.only_insert = 0;
    if (scoreboard.drops == 0) begin
      $display("FAIL: no insert was dropped at full occupancy");
      scoreboard.errors++;
    end

    // Clear in the middle of traffic
    driver.extract_pct = 40;
    run(500);
    quiet();
    heap_if.clear = 1'b1;
    @(posedge clk);
    @(negedge clk);
    heap_if.clear = 1'b0;
    scoreboard.model.keys.delete();
    run(2000);

    // Clear while operations still descend the levels. The clear also takes
    // back the request on offer, which the handshake rule allows.
    for (int n = 0; n < 8; n++) begin
      run(50 + 37 * n);
      heap_if.clear = 1'b1;
      heap_if.req_valid = 1'b0;
      @(posedge clk);
      @(negedge clk);
      heap_if.clear = 1'b0;
      scoreboard.model.keys.delete();
    end
    run(2000);

    // Drain
    level_to(0);
    run(10);

    $display("heap: %0d inserts, %0d extracts, %0d drops", scoreboard.inserts, scoreboard.extracts,
             scoreboard.drops);
    if (scoreboard.errors == 0 && scoreboard.extracts > 1000) $display("PASS");
    else $display("FAIL: %0d errors", scoreboard.errors);
    $finish;
  end
endmodule

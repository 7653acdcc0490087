// Random requests to hsl_arb_age against a least-recently-granted list model.
`timescale 1ns / 1ps

interface hsl_arb_if #(
    parameter int N = 7
) (
    input logic clk
);
  logic         rst_n;
  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] grant;
endinterface

// Keeps the requesters in order of last grant, the longest waiting first.
class arb_model #(
    int N = 7
);
  int order_q[$];

  function void reset();
    order_q.delete();
    for (int i = 0; i < N; i++) order_q.push_back(i);
  endfunction

  function logic [N-1:0] expected_grant(logic [N-1:0] req);
    foreach (order_q[k]) begin
      if (req[order_q[k]]) return N'(1) << order_q[k];
    end
    return '0;
  endfunction

  function void take(int winner);
    foreach (order_q[k]) begin
      if (order_q[k] == winner) begin
        order_q.delete(k);
        break;
      end
    end
    order_q.push_back(winner);
  endfunction
endclass

class arb_scoreboard #(
    int N = 7
);
  arb_model #(N) model;
  int errors = 0;
  int grants = 0;

  function new();
    model = new();
    model.reset();
  endfunction

  function void check(logic [N-1:0] req, logic advance, logic [N-1:0] grant);
    logic [N-1:0] expected;
    expected = model.expected_grant(req);
    if (grant !== expected) begin
      $display("FAIL: req %b gave grant %b, expected %b", req, grant, expected);
      errors++;
    end
    if (advance && expected != 0) begin
      grants++;
      for (int i = 0; i < N; i++) if (expected[i]) model.take(i);
    end
  endfunction
endclass

// Holds each request until it is granted, as the buffer clients do.
class arb_driver #(
    int N = 7
);
  virtual hsl_arb_if #(N) vif;
  int unsigned req_pct = 50;
  int unsigned advance_pct = 80;

  function new(virtual hsl_arb_if #(N) vif);
    this.vif = vif;
  endfunction

  function void drive(logic [N-1:0] taken);
    logic [N-1:0] req;
    req = vif.req & ~taken;
    for (int i = 0; i < N; i++) begin
      if (!req[i] && $urandom_range(99) < req_pct) req[i] = 1'b1;
    end
    vif.req = req;
    vif.advance = (req != 0) && ($urandom_range(99) < advance_pct);
  endfunction
endclass

class arb_phase;
  rand int unsigned req_pct;
  rand int unsigned advance_pct;
  constraint c_rates {
    req_pct inside {[5 : 100]};
    advance_pct inside {[20 : 100]};
  }
endclass

module tb_hsl_arb_age #(
    parameter int N = 7
);
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_arb_if #(N) arb_if (.clk(clk));

  hsl_arb_age #(
      .N(N)
  ) dut (
      .clk    (clk),
      .rst_n  (arb_if.rst_n),
      .req    (arb_if.req),
      .advance(arb_if.advance),
      .grant  (arb_if.grant)
  );

  arb_scoreboard #(N) scoreboard;
  arb_driver #(N) driver;
  int cycle = 0;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic step();
    logic [N-1:0] taken;
    @(posedge clk);
    taken = arb_if.advance ? arb_if.grant : '0;
    if (arb_if.rst_n) scoreboard.check(arb_if.req, arb_if.advance, arb_if.grant);
    @(negedge clk);
    driver.drive(taken);
  endtask

  task automatic apply_reset();
    arb_if.rst_n = 1'b0;
    arb_if.req = '0;
    arb_if.advance = 1'b0;
    repeat (2) @(posedge clk);
    scoreboard.model.reset();
    @(negedge clk);
    arb_if.rst_n = 1'b1;
  endtask

  initial begin
    arb_phase phase;
    int errors;
    scoreboard = new();
    driver = new(arb_if);
    phase = new();
    errors = 0;

    // Start high so the first reset has a falling edge, as at power-up.
    arb_if.rst_n = 1'b1;
    #1;
    apply_reset();

    // ALL REQUESTING
    driver.req_pct = 100;
    driver.advance_pct = 100;
    repeat (5 * N) step();

    // RANDOM
    repeat (10) begin
      if (!phase.randomize()) begin
        $display("FAIL: randomize");
        errors++;
      end
      driver.req_pct = phase.req_pct;
      driver.advance_pct = phase.advance_pct;
      repeat (500) step();
    end

    // RESET UNDER TRAFFIC
    apply_reset();
    driver.req_pct = 60;
    driver.advance_pct = 70;
    repeat (500) step();

    errors += scoreboard.errors;
    if (scoreboard.grants < 1000) begin
      $display("FAIL: only %0d grants", scoreboard.grants);
      errors++;
    end
    if (errors == 0) $display("PASS: tb_hsl_arb_age N=%0d, %0d grants", N, scoreboard.grants);
    else $display("FAIL: tb_hsl_arb_age with %0d errors", errors);
    $finish;
  end
endmodule

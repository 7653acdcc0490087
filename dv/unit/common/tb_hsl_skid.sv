// Random traffic through hsl_skid against a queue model.
`timescale 1ns / 1ps

interface hsl_skid_if #(
    parameter int WIDTH = 8
) (
    input logic clk
);
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
endinterface

class skid_phase;
  rand int unsigned push_pct;
  rand int unsigned pop_pct;
  constraint c_rates {
    push_pct inside {[0 : 100]};
    pop_pct inside {[0 : 100]};
  }
endclass

class skid_scoreboard #(
    int WIDTH = 8
);
  logic [WIDTH-1:0] model_q[$];
  int               errors      = 0;
  int               checked     = 0;

  function void pop(logic [WIDTH-1:0] data);
    logic [WIDTH-1:0] expected;
    if (model_q.size() == 0) begin
      $display("FAIL: pop of %h from an empty model", data);
      errors++;
      return;
    end
    expected = model_q.pop_front();
    checked++;
    if (data !== expected) begin
      $display("FAIL: popped %h, expected %h", data, expected);
      errors++;
    end
    if (model_q.size() > 2) begin
      $display("FAIL: %0d words held, a skid buffer holds 2", model_q.size());
      errors++;
    end
  endfunction
endclass

class skid_monitor #(
    int WIDTH = 8
);
  virtual hsl_skid_if #(WIDTH) vif;
  skid_scoreboard #(WIDTH) scoreboard;
  bit in_fire;
  bit out_fire;

  function new(virtual hsl_skid_if #(WIDTH) vif, skid_scoreboard#(WIDTH) scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  function void sample ();
    in_fire  = vif.rst_n && vif.in_valid && vif.in_ready;
    out_fire = vif.rst_n && vif.out_valid && vif.out_ready;
    if (out_fire) scoreboard.pop(vif.out_data);
    if (in_fire) scoreboard.model_q.push_back(vif.in_data);
  endfunction
endclass

class skid_driver #(
    int WIDTH = 8
);
  virtual hsl_skid_if #(WIDTH) vif;
  int unsigned push_pct = 50;
  int unsigned pop_pct = 50;

  function new(virtual hsl_skid_if #(WIDTH) vif);
    this.vif = vif;
  endfunction

  function void drive(bit in_fire);
    if (!vif.in_valid || in_fire) begin
      vif.in_valid = ($urandom_range(99) < push_pct);
      vif.in_data  = WIDTH'($urandom());
    end
    vif.out_ready = ($urandom_range(99) < pop_pct);
  endfunction
endclass

module tb_hsl_skid #(
    parameter int WIDTH = 16
);
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_skid_if #(WIDTH) skid_if (.clk(clk));

  hsl_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (skid_if.rst_n),
      .in_valid (skid_if.in_valid),
      .in_ready (skid_if.in_ready),
      .in_data  (skid_if.in_data),
      .out_valid(skid_if.out_valid),
      .out_ready(skid_if.out_ready),
      .out_data (skid_if.out_data)
  );

  skid_scoreboard #(WIDTH) scoreboard;
  skid_monitor #(WIDTH) monitor;
  skid_driver #(WIDTH) driver;
  int cycle = 0;
  int errors = 0;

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
    monitor.sample();
    @(negedge clk);
    driver.drive(monitor.in_fire);
  endtask

  task automatic apply_reset();
    skid_if.rst_n = 1'b0;
    skid_if.in_valid = 1'b0;
    skid_if.out_ready = 1'b0;
    repeat (2) @(posedge clk);
    scoreboard.model_q.delete();
    @(negedge clk);
    skid_if.rst_n = 1'b1;
  endtask

  task automatic run_phase(int unsigned push_pct, int unsigned pop_pct, int cycles);
    driver.push_pct = push_pct;
    driver.pop_pct  = pop_pct;
    repeat (cycles) step();
  endtask

  initial begin
    skid_phase phase;
    int pops;
    scoreboard = new();
    monitor = new(skid_if, scoreboard);
    driver = new(skid_if);
    phase = new();

    // Start high so the first reset has a falling edge, as at power-up.
    skid_if.rst_n = 1'b1;
    #1;
    apply_reset();

    // FULL RATE
    run_phase(100, 100, 10);
    pops = 0;
    repeat (100) begin
      step();
      if (monitor.out_fire) pops++;
    end
    if (pops != 100) begin
      $display("FAIL: %0d pops in 100 cycles at full rate", pops);
      errors++;
    end

    // RANDOM
    repeat (10) begin
      if (!phase.randomize()) begin
        $display("FAIL: randomize");
        errors++;
      end
      run_phase(phase.push_pct, phase.pop_pct, 300);
    end

    // RESET UNDER TRAFFIC
    run_phase(100, 20, 20);
    apply_reset();
    run_phase(70, 70, 300);

    run_phase(0, 100, 10);
    errors += scoreboard.errors;
    if (scoreboard.model_q.size() != 0 || scoreboard.checked < 500) begin
      $display("FAIL: %0d left, %0d checked", scoreboard.model_q.size(), scoreboard.checked);
      errors++;
    end
    if (errors == 0) $display("PASS: tb_hsl_skid, %0d words", scoreboard.checked);
    else $display("FAIL: tb_hsl_skid with %0d errors", errors);
    $finish;
  end
endmodule

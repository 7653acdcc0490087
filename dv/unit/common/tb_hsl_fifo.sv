// Random push and pop traffic through hsl_fifo against a queue model.
`timescale 1ns / 1ps

interface hsl_fifo_if #(
    parameter int WIDTH   = 8,
    parameter int COUNT_W = 4
) (
    input logic clk
);
  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
endinterface

// One phase of traffic with its own push and pop rates in percent.
class fifo_phase;
  rand int unsigned push_pct;
  rand int unsigned pop_pct;
  rand int unsigned cycles;
  constraint c_rates {
    push_pct inside {[0 : 100]};
    pop_pct inside {[0 : 100]};
    cycles inside {[50 : 400]};
  }
endclass

class fifo_scoreboard #(
    int WIDTH = 8
);
  logic [WIDTH-1:0] model_q[$];
  int               errors      = 0;
  int               checked     = 0;

  function void push(logic [WIDTH-1:0] data);
    model_q.push_back(data);
  endfunction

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
  endfunction

  function void check_count(int count);
    if (count != model_q.size()) begin
      $display("FAIL: count %0d, model holds %0d", count, model_q.size());
      errors++;
    end
  endfunction

  function void flush();
    model_q.delete();
  endfunction
endclass

// Samples both handshakes on the rising edge.
class fifo_monitor #(
    int WIDTH   = 8,
    int COUNT_W = 4
);
  virtual hsl_fifo_if #(WIDTH, COUNT_W) vif;
  fifo_scoreboard #(WIDTH) scoreboard;
  bit in_fire;
  bit out_fire;

  function new(virtual hsl_fifo_if #(WIDTH, COUNT_W) vif, fifo_scoreboard#(WIDTH) scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  // The count register lags the handshakes by one cycle, so it is checked
  // against the model before this edge is applied.
  function void sample ();
    in_fire  = vif.rst_n && vif.in_valid && vif.in_ready;
    out_fire = vif.rst_n && vif.out_valid && vif.out_ready;
    if (vif.rst_n) scoreboard.check_count(int'(vif.count));
    if (out_fire) scoreboard.pop(vif.out_data);
    if (in_fire) scoreboard.push(vif.in_data);
  endfunction
endclass

// Drives new values on the falling edge and keeps offered data until taken.
class fifo_driver #(
    int WIDTH   = 8,
    int COUNT_W = 4
);
  virtual hsl_fifo_if #(WIDTH, COUNT_W) vif;
  int unsigned push_pct = 50;
  int unsigned pop_pct = 50;

  function new(virtual hsl_fifo_if #(WIDTH, COUNT_W) vif);
    this.vif = vif;
  endfunction

  function logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] data;
    logic [31:0] chunk;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) chunk = $urandom();
      data[i] = chunk[i%32];
    end
    return data;
  endfunction

  function void drive(bit in_fire);
    if (!vif.in_valid || in_fire) begin
      vif.in_valid = ($urandom_range(99) < push_pct);
      vif.in_data  = random_data();
    end
    vif.out_ready = ($urandom_range(99) < pop_pct);
  endfunction

  function void idle();
    vif.in_valid  = 1'b0;
    vif.in_data   = '0;
    vif.out_ready = 1'b0;
  endfunction
endclass

module tb_hsl_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_fifo_if #(WIDTH, COUNT_W) fifo_if (.clk(clk));

  hsl_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) dut (
      .clk      (clk),
      .rst_n    (fifo_if.rst_n),
      .in_valid (fifo_if.in_valid),
      .in_ready (fifo_if.in_ready),
      .in_data  (fifo_if.in_data),
      .out_valid(fifo_if.out_valid),
      .out_ready(fifo_if.out_ready),
      .out_data (fifo_if.out_data),
      .count    (fifo_if.count)
  );

  fifo_scoreboard #(WIDTH) scoreboard;
  fifo_monitor #(WIDTH, COUNT_W) monitor;
  fifo_driver #(WIDTH, COUNT_W) driver;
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

  task automatic apply_reset(int cycles);
    fifo_if.rst_n = 1'b0;
    driver.idle();
    repeat (cycles) begin
      @(posedge clk);
      if (fifo_if.in_ready || fifo_if.out_valid) begin
        $display("FAIL: handshake open in reset");
        errors++;
      end
    end
    scoreboard.flush();
    @(negedge clk);
    fifo_if.rst_n = 1'b1;
  endtask

  task automatic run_phase(int unsigned push_pct, int unsigned pop_pct, int cycles);
    driver.push_pct = push_pct;
    driver.pop_pct  = pop_pct;
    repeat (cycles) step();
  endtask

  // Streams with both sides always willing and checks one pop per cycle.
  task automatic check_throughput();
    int pops = 0;
    run_phase(100, 100, 4 * DEPTH + 10);
    repeat (100) begin
      step();
      if (monitor.out_fire) pops++;
    end
    if (pops != 100) begin
      $display("FAIL: %0d pops in 100 cycles at full rate", pops);
      errors++;
    end
  endtask

  initial begin
    fifo_phase phase;
    scoreboard = new();
    monitor = new(fifo_if, scoreboard);
    driver = new(fifo_if);
    phase = new();

    // Start high so the first reset has a falling edge, as at power-up.
    fifo_if.rst_n = 1'b1;
    #1;
    apply_reset(3);

    // DIRECTED
    run_phase(100, 0, 2 * DEPTH + 5);
    if (fifo_if.count != DEPTH || fifo_if.in_ready) begin
      $display("FAIL: not full after %0d pushes", 2 * DEPTH);
      errors++;
    end
    run_phase(0, 100, 2 * DEPTH + 5);
    if (fifo_if.count != 0 || fifo_if.out_valid) begin
      $display("FAIL: not empty after draining");
      errors++;
    end
    check_throughput();

    // RANDOM
    repeat (20) begin
      if (!phase.randomize()) begin
        $display("FAIL: randomize");
        errors++;
      end
      run_phase(phase.push_pct, phase.pop_pct, phase.cycles);
    end

    // RESET UNDER TRAFFIC
    run_phase(90, 30, 3 * DEPTH);
    apply_reset(2);
    step();
    run_phase(60, 60, 500);
    check_throughput();

    run_phase(0, 100, 4 * DEPTH + 10);
    errors += scoreboard.errors;
    if (scoreboard.model_q.size() != 0) begin
      $display("FAIL: %0d entries left in the model", scoreboard.model_q.size());
      errors++;
    end
    if (scoreboard.checked < 500) begin
      $display("FAIL: only %0d words checked", scoreboard.checked);
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS: tb_hsl_fifo WIDTH=%0d DEPTH=%0d, %0d words", WIDTH, DEPTH, scoreboard.checked
      );
    else $display("FAIL: tb_hsl_fifo with %0d errors", errors);
    $finish;
  end
endmodule

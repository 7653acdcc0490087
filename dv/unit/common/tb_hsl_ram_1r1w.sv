// Random traffic on both ports of hsl_ram_1r1w against an array model.
`timescale 1ns / 1ps

interface hsl_ram_1r1w_if #(
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 6
) (
    input logic clk
);
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
endinterface

class ram_1r1w_phase;
  rand int unsigned read_pct;
  rand int unsigned write_pct;
  rand int unsigned window;
  constraint c_mix {
    read_pct inside {[10 : 100]};
    write_pct inside {[0 : 100]};
    window inside {[2 : 64]};
  }
endclass

class ram_1r1w_scoreboard #(
    int WIDTH = 32
);
  logic [WIDTH-1:0] model[int];
  int               errors      = 0;
  int               checked     = 0;

  function void check(int addr, logic [WIDTH-1:0] expected, logic [WIDTH-1:0] data);
    checked++;
    if (data !== expected) begin
      $display("FAIL: address %0d read %h, expected %h", addr, data, expected);
      errors++;
    end
  endfunction
endclass

// Reads and writes cluster in a moving window. The two ports never meet on
// one address in a cycle, which the wrapper forbids.
class ram_1r1w_driver #(
    int WIDTH  = 32,
    int DEPTH  = 64,
    int ADDR_W = 6
);
  virtual hsl_ram_1r1w_if #(WIDTH, ADDR_W) vif;
  int unsigned read_pct = 80;
  int unsigned write_pct = 50;
  int unsigned window = 16;
  int base = 0;

  function new(virtual hsl_ram_1r1w_if #(WIDTH, ADDR_W) vif);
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

  function void drive();
    if ($urandom_range(99) < 2) base = $urandom_range(DEPTH - 1);
    vif.rd_en   = ($urandom_range(99) < read_pct);
    vif.wr_en   = ($urandom_range(99) < write_pct);
    vif.rd_addr = ADDR_W'((base + $urandom_range(window - 1)) % DEPTH);
    vif.wr_addr = ADDR_W'((base + $urandom_range(window - 1)) % DEPTH);
    if (vif.rd_en && vif.wr_en && vif.rd_addr == vif.wr_addr) vif.wr_en = 1'b0;
    vif.wr_data = random_data();
  endfunction
endclass

module tb_hsl_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int EXPECT_MACRO = -1
);
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_ram_1r1w_if #(WIDTH, ADDR_W) ram_if (.clk(clk));

  hsl_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk    (clk),
      .rd_en  (ram_if.rd_en),
      .rd_addr(ram_if.rd_addr),
      .rd_data(ram_if.rd_data),
      .wr_en  (ram_if.wr_en),
      .wr_addr(ram_if.wr_addr),
      .wr_data(ram_if.wr_data)
  );

  ram_1r1w_scoreboard #(WIDTH) scoreboard;
  ram_1r1w_driver #(WIDTH, DEPTH, ADDR_W) driver;
  int cycle = 0;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    ram_1r1w_phase phase;
    int errors;
    bit read_pending;
    int read_addr;
    logic [WIDTH-1:0] read_expected;
    scoreboard = new();
    driver = new(ram_if);
    phase = new();
    errors = 0;
    read_pending = 1'b0;
    read_addr = 0;

    // MACRO CHOICE
    if (EXPECT_MACRO >= 0 && dut.MACRO != EXPECT_MACRO) begin
      $display("FAIL: macro %0d chosen, expected %0d", dut.MACRO, EXPECT_MACRO);
      errors++;
    end

    ram_if.rd_en   = 1'b0;
    ram_if.wr_en   = 1'b0;
    ram_if.rd_addr = '0;
    ram_if.wr_addr = '0;
    ram_if.wr_data = '0;

    // FILL
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      ram_if.wr_en   = 1'b1;
      ram_if.wr_addr = ADDR_W'(a);
      ram_if.wr_data = driver.random_data();
      @(posedge clk);
      scoreboard.model[a] = ram_if.wr_data;
    end

    // RANDOM
    repeat (8) begin
      if (!phase.randomize()) begin
        $display("FAIL: randomize");
        errors++;
      end
      driver.read_pct = phase.read_pct;
      driver.write_pct = phase.write_pct;
      driver.window = phase.window;
      repeat (800) begin
        @(negedge clk);
        driver.drive();
        @(posedge clk);
        if (read_pending) scoreboard.check(read_addr, read_expected, ram_if.rd_data);
        read_pending = ram_if.rd_en;
        read_addr = int'(ram_if.rd_addr);
        read_expected = scoreboard.model[read_addr];
        if (ram_if.wr_en) scoreboard.model[int'(ram_if.wr_addr)] = ram_if.wr_data;
      end
    end

    errors += scoreboard.errors;
    if (scoreboard.checked < 1000) begin
      $display("FAIL: only %0d reads checked", scoreboard.checked);
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS: tb_hsl_ram_1r1w WIDTH=%0d DEPTH=%0d, %0d reads", WIDTH, DEPTH, scoreboard.checked
      );
    else $display("FAIL: tb_hsl_ram_1r1w with %0d errors", errors);
    $finish;
  end
endmodule

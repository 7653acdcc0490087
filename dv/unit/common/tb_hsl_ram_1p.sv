// Random reads and writes to hsl_ram_1p against an associative array model.
`timescale 1ns / 1ps

interface hsl_ram_1p_if #(
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 6
) (
    input logic clk
);
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
endinterface

class ram_1p_phase;
  rand int unsigned access_pct;
  rand int unsigned write_pct;
  rand int unsigned window;
  constraint c_mix {
    access_pct inside {[10 : 100]};
    write_pct inside {[0 : 90]};
    window inside {[1 : 64]};
  }
endclass

class ram_1p_scoreboard #(
    int WIDTH = 32
);
  logic [WIDTH-1:0] model[int];
  int               errors      = 0;
  int               checked     = 0;

  function void check(int addr, logic [WIDTH-1:0] data);
    if (!model.exists(addr)) return;
    checked++;
    if (data !== model[addr]) begin
      $display("FAIL: address %0d read %h, expected %h", addr, data, model[addr]);
      errors++;
    end
  endfunction
endclass

// Accesses cluster in a moving window, so reads often find written words.
class ram_1p_driver #(
    int WIDTH  = 32,
    int DEPTH  = 64,
    int ADDR_W = 6
);
  virtual hsl_ram_1p_if #(WIDTH, ADDR_W) vif;
  int unsigned access_pct = 80;
  int unsigned write_pct = 50;
  int unsigned window = 16;
  int base = 0;

  function new(virtual hsl_ram_1p_if #(WIDTH, ADDR_W) vif);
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
    vif.en    = ($urandom_range(99) < access_pct);
    vif.we    = ($urandom_range(99) < write_pct);
    vif.addr  = ADDR_W'((base + $urandom_range(window - 1)) % DEPTH);
    vif.wdata = random_data();
  endfunction
endclass

module tb_hsl_ram_1p #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int EXPECT_MACRO = -1
);
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_ram_1p_if #(WIDTH, ADDR_W) ram_if (.clk(clk));

  hsl_ram_1p #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk  (clk),
      .en   (ram_if.en),
      .we   (ram_if.we),
      .addr (ram_if.addr),
      .wdata(ram_if.wdata),
      .rdata(ram_if.rdata)
  );

  ram_1p_scoreboard #(WIDTH) scoreboard;
  ram_1p_driver #(WIDTH, DEPTH, ADDR_W) driver;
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
    ram_1p_phase phase;
    int errors;
    bit read_pending;
    int read_addr;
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

    ram_if.en = 1'b0;
    ram_if.we = 1'b0;
    ram_if.addr = '0;
    ram_if.wdata = '0;

    // FILL
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      ram_if.en = 1'b1;
      ram_if.we = 1'b1;
      ram_if.addr = ADDR_W'(a);
      ram_if.wdata = driver.random_data();
      @(posedge clk);
      scoreboard.model[a] = ram_if.wdata;
    end

    // RANDOM
    repeat (8) begin
      if (!phase.randomize()) begin
        $display("FAIL: randomize");
        errors++;
      end
      driver.access_pct = phase.access_pct;
      driver.write_pct = phase.write_pct;
      driver.window = phase.window;
      repeat (800) begin
        @(negedge clk);
        driver.drive();
        @(posedge clk);
        if (read_pending) scoreboard.check(read_addr, ram_if.rdata);
        read_pending = ram_if.en && !ram_if.we;
        read_addr = int'(ram_if.addr);
        if (ram_if.en && ram_if.we) scoreboard.model[int'(ram_if.addr)] = ram_if.wdata;
      end
    end

    errors += scoreboard.errors;
    if (scoreboard.checked < 1000) begin
      $display("FAIL: only %0d reads checked", scoreboard.checked);
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS: tb_hsl_ram_1p WIDTH=%0d DEPTH=%0d, %0d reads", WIDTH, DEPTH, scoreboard.checked
      );
    else $display("FAIL: tb_hsl_ram_1p with %0d errors", errors);
    $finish;
  end
endmodule

// Reset assertion and release timing of hsl_rst_sync against a cycle count.
`timescale 1ns / 1ps

class rst_sync_checker #(
    int STAGES = 2
);
  int errors = 0;
  int high_edges = 0;
  int releases = 0;

  // Counts rising clock edges seen with the input high since it last fell.
  function void on_clock(logic rst_in_n, logic rst_out_n);
    logic expected;
    expected = rst_in_n && (high_edges >= STAGES);
    if (rst_out_n !== expected) begin
      $display("FAIL: output %b after %0d edges with input high, expected %b", rst_out_n,
               high_edges, expected);
      errors++;
    end
    if (rst_in_n) begin
      if (high_edges == STAGES - 1) releases++;
      high_edges++;
    end else begin
      high_edges = 0;
    end
  endfunction

  function void on_input_fall(logic rst_out_n);
    high_edges = 0;
    if (rst_out_n !== 1'b0) begin
      $display("FAIL: output still high after the input fell");
      errors++;
    end
  endfunction
endclass

module tb_hsl_rst_sync #(
    parameter int STAGES = 2
);
  localparam int WATCHDOG_CYCLES = 50000;

  logic clk = 1'b0;
  logic rst_in_n;
  logic rst_out_n;
  always #5 clk = ~clk;

  hsl_rst_sync #(
      .STAGES(STAGES)
  ) dut (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_out_n)
  );

  rst_sync_checker #(STAGES) checker_model;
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
    int errors;
    errors = 0;
    checker_model = new();
    rst_in_n = 1'b0;
    #1;
    fork
      forever begin
        @(posedge clk);
        checker_model.on_clock(rst_in_n, rst_out_n);
      end
    join_none

    // Input changes land away from the clock edge, either early or late in
    // the low phase, and are held for a random number of cycles.
    repeat (200) begin
      @(negedge clk);
      #($urandom_range(1, 4));
      rst_in_n = 1'b1;
      repeat ($urandom_range(0, 2 * STAGES + 2)) @(posedge clk);
      #($urandom_range(1, 4));
      rst_in_n = 1'b0;
      #0.5;
      checker_model.on_input_fall(rst_out_n);
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end

    errors = checker_model.errors;
    if (checker_model.releases < 50) begin
      $display("FAIL: only %0d releases seen", checker_model.releases);
      errors++;
    end
    if (errors == 0)
      $display("PASS: tb_hsl_rst_sync STAGES=%0d, %0d releases", STAGES, checker_model.releases);
    else $display("FAIL: tb_hsl_rst_sync with %0d errors", errors);
    $finish;
  end
endmodule

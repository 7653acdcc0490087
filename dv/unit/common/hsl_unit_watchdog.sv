// Cycle watchdog of a unit testbench, with an optional limit on cycles without progress.
module hsl_unit_watchdog #(
    parameter longint LIMIT = 1_000_000,
    parameter longint STALL_LIMIT = 0  // 0 leaves progress unchecked
) (
    input logic clk,
    input logic progress,
    input logic done
);
  longint cycles = 0;
  longint last_progress = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (progress) last_progress <= cycles;
    if (!done && (cycles > LIMIT || (STALL_LIMIT > 0 && cycles - last_progress > STALL_LIMIT)))
    begin
      if (STALL_LIMIT > 0)
        $display(
            "FAIL: watchdog after %0d cycles, last progress at cycle %0d", cycles, last_progress
        );
      else $display("FAIL: watchdog after %0d cycles", cycles);
      $finish;
    end
  end
endmodule

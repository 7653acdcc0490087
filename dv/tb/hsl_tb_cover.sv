// Samples the cover points that the testbench classes queue.
module hsl_tb_cover #(
    parameter int ROWS = 16
) (
    input logic clk
);
  hsl_tb_pkg::hsl_tb_cover_points points;

  initial begin
    points = new(ROWS);
    forever begin
      @(posedge clk);
      points.sample_queued();
    end
  end

  // The last records of a test are queued in the cycle of its $finish.
  final points.sample_queued();
endmodule

// Proof harness for hsl_fifo: order, count and nothing lost or duplicated.
module fifo_order #(
    parameter integer WIDTH = 4,
    parameter integer DEPTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready,
    input wire             watch_pick
);

  localparam integer COUNT_W = $clog2(DEPTH + 1);

  wire               in_ready;
  wire               out_valid;
  wire [  WIDTH-1:0] out_data;
  wire [COUNT_W-1:0] count;

  hsl_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // RESET ONCE
  reg started_q = 1'b0;
  reg live_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    live_q    <= started_q;
  end

  always @(*) begin
    assume (rst_n == started_q);
  end

  // SCOREBOARD
  // One push chosen at random is watched. The number of entries ahead of it
  // is counted down on each pop, and the pop that takes it must show its data.
  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  reg [COUNT_W-1:0] held_q;
  reg               watching_q;
  reg [  WIDTH-1:0] watch_data_q;
  reg [COUNT_W-1:0] watch_ahead_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= {COUNT_W{1'b0}};
      watching_q <= 1'b0;
    end else begin
      held_q <= held_q + push - pop;
      if (watching_q && pop) begin
        if (watch_ahead_q == 0) begin
          watching_q <= 1'b0;
        end else begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
        end
      end
      if (push && watch_pick && !watching_q) begin
        watching_q    <= 1'b1;
        watch_data_q  <= in_data;
        watch_ahead_q <= held_q - pop;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (live_q) begin
      assert (count == held_q);
      assert (in_ready == (held_q != DEPTH));
      assert (out_valid == (held_q != 0));
      if (watching_q) begin
        assert (watch_ahead_q < held_q);
        if (pop && watch_ahead_q == 0) begin
          assert (out_data == watch_data_q);
        end
      end
    end
  end

endmodule

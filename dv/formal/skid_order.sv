// Proof harness for hsl_skid: order and nothing lost or duplicated.
module skid_order #(
    parameter integer WIDTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready,
    input wire             watch_pick
);

  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;

  hsl_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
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
  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  reg [      1:0] held_q;
  reg             watching_q;
  reg [WIDTH-1:0] watch_data_q;
  reg [      1:0] watch_ahead_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= 2'd0;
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
      assert (held_q <= 2);
      assert (in_ready == (held_q != 2));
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

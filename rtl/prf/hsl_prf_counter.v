// One 64-bit event counter with a 16-bit low part and a deferred carry.
module hsl_prf_counter #(
    parameter integer INC_W = 16
) (
    clk,
    rst_n,
    clear,
    count_en,
    inc,
    low,
    carry,
    high
);

  `include "hsl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire count_en;
  input wire [INC_W-1:0] inc;
  output wire [HSL_PRF_LOW_W-1:0] low;
  output wire carry;
  output wire [HSL_PRF_HIGH_W-1:0] high;

  localparam integer LOW_W = HSL_PRF_LOW_W;
  localparam integer HIGH_W = HSL_PRF_HIGH_W;

  reg  [ LOW_W-1:0] low_q;
  reg               carry_q;
  reg  [HIGH_W-1:0] high_q;

  wire [   LOW_W:0] low_sum;

  assign low_sum = {1'b0, low_q} + {{(LOW_W + 1 - INC_W) {1'b0}}, inc};

  // The carry out of the low part is added to the high part one cycle later,
  // so the count is high_q + carry_q above low_q and a reader adds them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= {LOW_W{1'b0}};
      carry_q <= 1'b0;
      high_q  <= {HIGH_W{1'b0}};
    end else if (clear) begin
      low_q   <= {LOW_W{1'b0}};
      carry_q <= 1'b0;
      high_q  <= {HIGH_W{1'b0}};
    end else begin
      if (count_en) begin
        low_q   <= low_sum[LOW_W-1:0];
        carry_q <= low_sum[LOW_W];
      end else begin
        carry_q <= 1'b0;
      end
      high_q <= high_q + {{(HIGH_W - 1) {1'b0}}, carry_q};
    end
  end

  assign low   = low_q;
  assign carry = carry_q;
  assign high  = high_q;

endmodule

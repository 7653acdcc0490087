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
  localparam integer HALF_W = HIGH_W / 2;
  localparam [HALF_W-1:0] HALF_FULL = {HALF_W{1'b1}};
  localparam [HALF_W-1:0] HALF_NEAR_FULL = {{(HALF_W - 1) {1'b1}}, 1'b0};

  reg  [ LOW_W-1:0] low_q;
  reg               carry_q;
  reg  [HIGH_W-1:0] high_q;
  reg               half_full_q;  // the lower half of high_q is all ones

  wire [   LOW_W:0] low_sum;
  wire              half_full_next;

  assign low_sum = {1'b0, low_q} + {{(LOW_W + 1 - INC_W) {1'b0}}, inc};

  // The high part is incremented in two halves. The carry between them is
  // known a cycle ahead from half_full_q, so no carry runs through all 48 bits.
  assign half_full_next = carry_q ? (high_q[HALF_W-1:0] == HALF_NEAR_FULL) :
      (high_q[HALF_W-1:0] == HALF_FULL);

  // The carry out of the low part is added to the high part one cycle later,
  // so the count is high_q + carry_q above low_q and a reader adds them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q       <= {LOW_W{1'b0}};
      carry_q     <= 1'b0;
      high_q      <= {HIGH_W{1'b0}};
      half_full_q <= 1'b0;
    end else if (clear) begin
      low_q       <= {LOW_W{1'b0}};
      carry_q     <= 1'b0;
      high_q      <= {HIGH_W{1'b0}};
      half_full_q <= 1'b0;
    end else begin
      if (count_en) begin
        low_q   <= low_sum[LOW_W-1:0];
        carry_q <= low_sum[LOW_W];
      end else begin
        carry_q <= 1'b0;
      end
      high_q[HALF_W-1:0] <= high_q[HALF_W-1:0] + {{(HALF_W - 1) {1'b0}}, carry_q};
      high_q[HIGH_W-1:HALF_W] <= high_q[HIGH_W-1:HALF_W] +
          {{(HIGH_W - HALF_W - 1) {1'b0}}, carry_q && half_full_q};
      half_full_q <= half_full_next;
    end
  end

  assign low   = low_q;
  assign carry = carry_q;
  assign high  = high_q;

endmodule

// Penalty of an overflowed item, gap(q_len) + gap(p_len), over three steps.
module hsl_tbk_ovf (
    clk,
    rst_n,
    step_mul,
    step_add,
    step_min,
    step_sum,
    q_len,
    p_len,
    pen_o1,
    pen_e1,
    pen_o2,
    pen_e2,
    penalty
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam integer PEN_W = HSL_IPEN_PENALTY_W;
  localparam integer COST_W = LEN_W + HSL_PEN_W + 1;

  input wire clk;
  input wire rst_n;

  // STEPS, ONE CYCLE EACH IN THIS ORDER
  input wire step_mul;
  input wire step_add;
  input wire step_min;
  input wire step_sum;

  // ITEM AND PENALTIES
  input wire [LEN_W-1:0] q_len;
  input wire [LEN_W-1:0] p_len;
  input wire [HSL_PEN_W-1:0] pen_o1;
  input wire [HSL_PEN_W-1:0] pen_e1;
  input wire [HSL_PEN_W-1:0] pen_o2;
  input wire [HSL_PEN_W-1:0] pen_e2;
  output wire [PEN_W-1:0] penalty;  // valid in the cycle after step_sum

  localparam integer HALF_W = HSL_PEN_W / 2;
  localparam integer LOW_W = COST_W / 2;
  localparam integer HIGH_W = COST_W - LOW_W;

  // The multiplies are split over the two first steps: the low half of the
  // extension penalty in step_mul, the high half with the opening penalty in
  // step_add.
  reg     [COST_W-1:0] cost_q[0:3];  // o1/e1 and o2/e2 for the query, then the path
  reg     [COST_W-1:0] high_q[0:3];  // length times the high half of e, not yet shifted
  reg     [COST_W-1:0] gap_q [0:1];
  reg     [   LOW_W:0] sum_low_q;  // with its carry
  reg     [  HIGH_W:0] sum_high_q;
  integer              i;

  function [COST_W-1:0] times;
    input [LEN_W-1:0] length;
    input [HALF_W-1:0] extend;
    begin
      times = {
        {(COST_W - LEN_W - HALF_W) {1'b0}}, {{HALF_W{1'b0}}, length} * {{LEN_W{1'b0}}, extend}
      };
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 4; i = i + 1) begin
        cost_q[i] <= {COST_W{1'b0}};
        high_q[i] <= {COST_W{1'b0}};
      end
      gap_q[0]   <= {COST_W{1'b0}};
      gap_q[1]   <= {COST_W{1'b0}};
      sum_low_q  <= {(LOW_W + 1) {1'b0}};
      sum_high_q <= {(HIGH_W + 1) {1'b0}};
    end else begin
      if (step_mul) begin
        cost_q[0] <= times(q_len, pen_e1[HALF_W-1:0]);
        cost_q[1] <= times(q_len, pen_e2[HALF_W-1:0]);
        cost_q[2] <= times(p_len, pen_e1[HALF_W-1:0]);
        cost_q[3] <= times(p_len, pen_e2[HALF_W-1:0]);
        high_q[0] <= times(q_len, pen_e1[HSL_PEN_W-1:HALF_W]);
        high_q[1] <= times(q_len, pen_e2[HSL_PEN_W-1:HALF_W]);
        high_q[2] <= times(p_len, pen_e1[HSL_PEN_W-1:HALF_W]);
        high_q[3] <= times(p_len, pen_e2[HSL_PEN_W-1:HALF_W]);
      end
      if (step_add) begin
        cost_q[0] <= cost_q[0] + (high_q[0] << HALF_W) + {{(COST_W - HSL_PEN_W) {1'b0}}, pen_o1};
        cost_q[1] <= cost_q[1] + (high_q[1] << HALF_W) + {{(COST_W - HSL_PEN_W) {1'b0}}, pen_o2};
        cost_q[2] <= cost_q[2] + (high_q[2] << HALF_W) + {{(COST_W - HSL_PEN_W) {1'b0}}, pen_o1};
        cost_q[3] <= cost_q[3] + (high_q[3] << HALF_W) + {{(COST_W - HSL_PEN_W) {1'b0}}, pen_o2};
      end
      if (step_min) begin
        gap_q[0] <= (q_len == {LEN_W{1'b0}}) ? {COST_W{1'b0}} :
            (cost_q[0] < cost_q[1]) ? cost_q[0] : cost_q[1];
        gap_q[1] <= (p_len == {LEN_W{1'b0}}) ? {COST_W{1'b0}} :
            (cost_q[2] < cost_q[3]) ? cost_q[2] : cost_q[3];
      end
      if (step_sum) begin
        sum_low_q  <= {1'b0, gap_q[0][LOW_W-1:0]} + {1'b0, gap_q[1][LOW_W-1:0]};
        sum_high_q <= {1'b0, gap_q[0][COST_W-1:LOW_W]} + {1'b0, gap_q[1][COST_W-1:LOW_W]};
      end
    end
  end

  // The sum of the two gaps is split over two cycles, the halves first and
  // then the carry into the upper half. It stays under 2^30, so the field
  // never saturates.
  assign penalty = {
    {(PEN_W - COST_W - 1) {1'b0}},
    sum_high_q + {{HIGH_W{1'b0}}, sum_low_q[LOW_W]},
    sum_low_q[LOW_W-1:0]
  };

endmodule

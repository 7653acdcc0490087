// Gap rule and distance threshold of a chain pair, one carry chain or narrow multiply per stage.
module hsl_gpf_limit (
    clk,
    rst_n,
    start,
    q_start_b,
    q_end_a,
    max_gap,
    factor,
    slack,
    done,
    gap_fail,
    limit
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [HSL_QPOS_W-1:0] q_start_b;
  input wire [HSL_QPOS_W-1:0] q_end_a;
  input wire [HSL_GAP_W-1:0] max_gap;
  input wire [HSL_JD_THRESH_W-1:0] factor;
  input wire [HSL_JD_SLACK_W-1:0] slack;
  output wire done;
  output wire gap_fail;  // b starts before a ends, or the gap is over the maximum
  output wire [HSL_DIST_W:0] limit;

  localparam [20:0] DIST_LIMIT = (1 << HSL_DIST_W) - 1;
  localparam integer STAGES = 5;

  reg [STAGES-1:0] valid_q;
  reg [16:0] gap_low_q;  // low half and its carry
  reg [32:0] gap_q;
  reg fail_q;
  reg [15:0] part_low_q;
  reg [15:0] part_high_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [23:0] scaled_q;  // fraction bits dropped
  /* verilator lint_on UNUSEDSIGNAL */
  reg [20:0] limit_q;
  wire [20:0] limit_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], start};
    end
  end

  assign limit_sum = {1'b0, scaled_q[23:4]} + {5'd0, slack};

  // The 33-bit difference is formed in two halves.
  always @(posedge clk) begin
    gap_low_q <= {1'b0, q_start_b[15:0]} + {1'b0, ~q_end_a[15:0]} + 17'd1;
    gap_q <= {
      {1'b0, q_start_b[31:16]} + {1'b1, ~q_end_a[31:16]} + {16'd0, gap_low_q[16]}, gap_low_q[15:0]
    };
    fail_q <= gap_q[32] || (gap_q[31:0] > {16'd0, max_gap});
    part_low_q <= factor * gap_q[7:0];
    part_high_q <= factor * gap_q[15:8];
    scaled_q <= {8'd0, part_low_q} + {part_high_q, 8'd0};
    limit_q <= (limit_sum > DIST_LIMIT) ? DIST_LIMIT : limit_sum;
  end

  assign done = valid_q[STAGES-1];
  assign gap_fail = fail_q;
  assign limit = limit_q;

endmodule

// Range bound lane: the least of the three far range sums of each anchor.
module hsl_pea_chain_range #(
    parameter integer DELAY = 3
) (
    clk,
    rst_n,
    advance,
    res_valid,
    res_found,
    res_key,
    take,
    cur_span,
    cur_r_end,
    cur_q_end,
    bound_valid,
    bound
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_chain.vh"

  input wire clk;
  input wire rst_n;
  input wire advance;

  // RANGE ANSWERS
  input wire res_valid;
  input wire res_found;
  input wire [HSL_RKEY_W-1:0] res_key;

  // ANCHOR TAKING ITS ANSWER AND ITS FIELDS ONE STAGE LATER
  input wire take;
  input wire [HSL_SPAN_W-1:0] cur_span;
  input wire [HSL_AN_R_END_W-1:0] cur_r_end;
  input wire [HSL_QPOS_W-1:0] cur_q_end;

  // BOUND DELAY + 3 STAGES AFTER THE TAKE
  output wire bound_valid;
  output wire [HSL_CHN_BOUND_W-1:0] bound;

  localparam integer RES_W = 1 + HSL_RKEY_W;
  localparam integer RES_DEPTH = 16;
  localparam integer SUM_W = 26;
  localparam integer WIDE_W = 38;
  localparam signed [WIDE_W-1:0] SCORE_MAX = 38'sh7F_FFFF;

  genvar stage;

  // Upper saturation of a wide signed sum. The lower end stays exact, because
  // no sum falls below -2^25.
  function signed [SUM_W-1:0] clip;
    input signed [WIDE_W-1:0] value;
    begin
      clip = (value > SCORE_MAX) ? SCORE_MAX[SUM_W-1:0] : value[SUM_W-1:0];
    end
  endfunction

  // ANSWER FIFO
  // Answers wait here because the pipeline may stop while the range tree
  // keeps its fixed latency. At most 15 answers are outstanding, one per
  // anchor between the query and this lane, so 16 entries never fill.
  wire             fifo_valid;
  wire [RES_W-1:0] fifo_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             fifo_in_ready;  // observed by the bound checker
  wire [      4:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hsl_fifo #(
      .WIDTH(RES_W),
      .DEPTH(RES_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (res_valid),
      .in_ready (fifo_in_ready),
      .in_data  ({res_found, res_key}),
      .out_valid(fifo_valid),
      .out_ready(take),
      .out_data (fifo_word),
      .count    (fifo_count)
  );

  // TAKE
  reg                  found1_q;
  reg [HSL_RKEY_W-1:0] key1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found1_q <= 1'b0;
    end else if (advance) begin
      found1_q <= take && fifo_valid && fifo_word[RES_W-1];
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      key1_q <= fifo_word[HSL_RKEY_W-1:0];
    end
  end

  // SUMS
  wire signed [WIDE_W-1:0] wide_a;
  wire signed [WIDE_W-1:0] wide_b;
  wire signed [WIDE_W-1:0] wide_c;
  reg                      found2_q;
  reg signed  [ SUM_W-1:0] sum_a2_q;
  reg signed  [ SUM_W-1:0] sum_b2_q;
  reg signed  [ SUM_W-1:0] sum_c2_q;

  assign wide_a = $signed(
      {14'd0, key1_q[HSL_RKEY_A_LSB+:HSL_RKEY_A_W]}
  ) + $signed(
      {26'd0, cur_span, 4'd0}
  );
  assign wide_b = $signed(
      {{13{key1_q[HSL_RKEY_B_LSB+HSL_RKEY_BC_W-1]}}, key1_q[HSL_RKEY_B_LSB+:HSL_RKEY_BC_W]}
  ) + $signed(
      {18'd0, cur_r_end, 4'd0}
  );
  assign wide_c = $signed(
      {{13{key1_q[HSL_RKEY_C_LSB+HSL_RKEY_BC_W-1]}}, key1_q[HSL_RKEY_C_LSB+:HSL_RKEY_BC_W]}
  ) + $signed(
      {2'd0, cur_q_end, 4'd0}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found2_q <= 1'b0;
    end else if (advance) begin
      found2_q <= found1_q;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      sum_a2_q <= clip(wide_a);
      sum_b2_q <= clip(wide_b);
      sum_c2_q <= clip(wide_c);
    end
  end

  // LEAST SUM
  reg                     found_q  [3:DELAY+3];
  reg signed  [SUM_W-1:0] bound_q  [3:DELAY+3];
  wire signed [SUM_W-1:0] least_ab;
  wire                    c_least;

  assign least_ab = (sum_a2_q < sum_b2_q) ? sum_a2_q : sum_b2_q;
  assign c_least  = (sum_c2_q < sum_a2_q) && (sum_c2_q < sum_b2_q);

  generate
    for (stage = 3; stage <= DELAY + 3; stage = stage + 1) begin : g_bound
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          found_q[stage] <= 1'b0;
        end else if (advance) begin
          if (stage == 3) found_q[stage] <= found2_q;
          else found_q[stage] <= found_q[stage-1];
        end
      end

      always @(posedge clk) begin
        if (advance) begin
          if (stage == 3) bound_q[stage] <= c_least ? sum_c2_q : least_ab;
          else bound_q[stage] <= bound_q[stage-1];
        end
      end
    end
  endgenerate

  assign bound_valid = found_q[DELAY+3];
  assign bound = bound_q[DELAY+3];

endmodule

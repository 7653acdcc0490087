// Chaining PE: five-stage transition score of one predecessor against the incoming anchor.
module hsl_pea_chain_pe (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               advance,
    input  wire        [15:0] gamma,
    input  wire        [15:0] max_gap,
    // STAGE 0: incoming anchor and predecessor
    input  wire               cur_gc,
    input  wire        [15:0] cur_vertex,
    input  wire        [15:0] cur_r_end,
    input  wire        [31:0] cur_q_end,
    input  wire               pred_valid,
    input  wire        [15:0] pred_vertex,
    input  wire        [15:0] pred_r_end,
    input  wire        [31:0] pred_q_end,
    input  wire               gc_valid,
    input  wire        [15:0] gc_distance,
    // STAGE 1: span of the incoming anchor
    input  wire        [ 7:0] cur_span,
    // STAGE 4: graph chaining base score
    input  wire        [23:0] gc_base,
    // STAGE 5 RESULT
    output wire               score_valid,
    output wire signed [25:0] score
);

  // F(e, m) = round(16 log2(1 + m/64)) for e <= 6, and with m + 0.5 for e >= 7.
  localparam [319:0] LOG_EXACT = 320'h841ef7bdef739ce735ad6b58c6316b5ad6a529494a5284210739ce6318a52948420c631084108400;
  localparam [319:0] LOG_MIDPOINT = 320'h8420f7bdef739ce735ad6b58c6318b5ad6a529494a5294210739ce6318c529484210631884208420;
  localparam [31:0] ROUND_HALF = 32'd128;

  // STAGE 1: DIFFERENCES
  reg               valid1_q;
  reg               gc1_q;
  reg signed [16:0] dr1_q;
  reg signed [32:0] dq1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else if (advance) begin
      valid1_q <= cur_gc ? gc_valid : (pred_valid && (pred_vertex == cur_vertex));
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      gc1_q <= cur_gc;
      dr1_q <= cur_gc ? {1'b0, gc_distance} : ({1'b0, cur_r_end} - {1'b0, pred_r_end});
      dq1_q <= {1'b0, cur_q_end} - {1'b0, pred_q_end};
    end
  end

  // STAGE 2: MINIMUM AND DISTANCE
  wire               positive;
  wire               in_gap;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [17:0] dr_minus_dq;  // bit 16 is never needed
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [ 7:0] r_match;
  wire        [ 7:0] q_match;
  wire        [ 7:0] near_span;

  reg                valid2_q;
  reg                gc2_q;
  reg         [15:0] distance2_q;
  reg         [ 7:0] match2_q;

  assign positive = (dr1_q > 17'sd0) && (dq1_q > 33'sd0);
  assign in_gap = (dr1_q <= $signed({1'b0, max_gap})) && (dq1_q <= $signed({17'b0, max_gap}));
  assign dr_minus_dq = {dr1_q[16], dr1_q} - {dq1_q[16], dq1_q[16:0]};
  // min(span, dr, dq) from three compares side by side
  assign r_match = (dr1_q[16:0] < {9'b0, cur_span}) ? dr1_q[7:0] : cur_span;
  assign q_match = (dq1_q[16:0] < {9'b0, cur_span}) ? dq1_q[7:0] : cur_span;
  assign near_span = dr_minus_dq[17] ? r_match : q_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else if (advance) begin
      valid2_q <= valid1_q && (gc1_q || (positive && in_gap));
    end
  end

  // Both differences lie in [1, G] when the predecessor is valid, so 17 bits
  // of each are enough for |dr - dq|.
  always @(posedge clk) begin
    if (advance) begin
      gc2_q <= gc1_q;
      distance2_q <= gc1_q ? dr1_q[15:0] :
          (dr_minus_dq[17] ? (dq1_q[15:0] - dr1_q[15:0]) : dr_minus_dq[15:0]);
      match2_q <= near_span;
    end
  end

  // STAGE 3: GAMMA TIMES D AND LEADING ONE
  wire [16:0] log_input;
  reg [4:0] exponent;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] normalized;  // the leading one and the bits below m
  /* verilator lint_on UNUSEDSIGNAL */
  integer bit_index;

  assign log_input = {1'b0, distance2_q} + 17'd1;

  always @(*) begin
    exponent = 5'd0;
    for (bit_index = 1; bit_index < 17; bit_index = bit_index + 1) begin
      if (log_input[bit_index]) exponent = bit_index[4:0];
    end
  end

  assign normalized = log_input << (5'd16 - exponent);

  reg        valid3_q;
  reg        gc3_q;
  reg [31:0] product3_q;
  reg [ 4:0] exponent3_q;
  reg [ 5:0] mantissa3_q;
  reg [ 7:0] match3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
    end else if (advance) begin
      valid3_q <= valid2_q;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      gc3_q       <= gc2_q;
      product3_q  <= gamma * distance2_q;
      exponent3_q <= exponent;
      mantissa3_q <= normalized[15:10];
      match3_q    <= match2_q;
    end
  end

  // STAGE 4: LOG TABLE AND PENALTY SUM
  wire [ 4:0] fraction;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] penalty;  // the rounding drops the low byte
  /* verilator lint_on UNUSEDSIGNAL */

  assign fraction = (exponent3_q >= 5'd7) ? LOG_MIDPOINT[mantissa3_q*5+:5] : LOG_EXACT[mantissa3_q*5+:5];
  assign penalty = product3_q + {16'b0, exponent3_q, 11'b0} + {20'b0, fraction, 7'b0} + ROUND_HALF;

  reg        valid4_q;
  reg        gc4_q;
  reg [23:0] penalty4_q;
  reg [ 7:0] match4_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
    end else if (advance) begin
      valid4_q <= valid3_q;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      gc4_q      <= gc3_q;
      penalty4_q <= penalty[31:8];
      match4_q   <= match3_q;
    end
  end

  // STAGE 5: SUM
  wire [23:0] base;

  assign base = gc4_q ? gc_base : {12'b0, match4_q, 4'b0};

  reg               valid5_q;
  reg signed [25:0] score5_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid5_q <= 1'b0;
    end else if (advance) begin
      valid5_q <= valid4_q;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      score5_q <= {2'b0, base} - {2'b0, penalty4_q};
    end
  end

  assign score_valid = valid5_q;
  assign score = score5_q;

endmodule

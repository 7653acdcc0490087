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
    // STAGE 3: graph chaining base score
    input  wire        [23:0] gc_base,
    // STAGE 5 RESULT
    output wire               score_valid,
    output wire signed [25:0] score
);

  // F(e, m) = round(16 log2(1 + m/64)) for e <= 6, and with m + 0.5 for e >= 7.
  localparam [319:0] LOG_EXACT = 320'h841ef7bdef739ce735ad6b58c6316b5ad6a529494a5284210739ce6318a52948420c631084108400;
  localparam [319:0] LOG_MIDPOINT = 320'h8420f7bdef739ce735ad6b58c6318b5ad6a529494a5294210739ce6318c529484210631884208420;
  localparam [31:0] ROUND_HALF = 32'd128;

  // True when a == b + 1, with no carry chain. a + ~b is zero modulo 2^16
  // exactly when the sum bit of every position equals the carry from the
  // position below, and that carry is then the OR of the pair below. The
  // top value of b is excluded because b + 1 wraps there.
  function one_above;
    input [15:0] a;
    input [15:0] b;
    reg [15:0] sum_bit;
    reg [15:0] carry_in;
    begin
      sum_bit   = a ^ ~b;
      carry_in  = {a[14:0] | ~b[14:0], 1'b0};
      one_above = (sum_bit == carry_in) && !(&b);
    end
  endfunction

  // STAGE 1: DIFFERENCES
  // Only a query distance in [0, 65535] can pass the gap test, so the upper
  // halves are compared for equal or one above instead of subtracted, and
  // dq1_q keeps the low 16 bits.
  reg               valid1_q;
  reg               gc1_q;
  reg signed [16:0] dr1_q;
  reg               dq_fits1_q;
  reg        [15:0] dq1_q;
  wire       [16:0] dq_low;

  assign dq_low = {1'b0, cur_q_end[15:0]} - {1'b0, pred_q_end[15:0]};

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
      dq_fits1_q <= dq_low[16] ? one_above(
          cur_q_end[31:16], pred_q_end[31:16]
      ) : (cur_q_end[31:16] == pred_q_end[31:16]);
      dq1_q <= dq_low[15:0];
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

  assign positive = (dr1_q > 17'sd0) && dq_fits1_q && (dq1_q != 16'd0);
  assign in_gap = (dr1_q <= $signed({1'b0, max_gap})) && (dq1_q <= max_gap);
  assign dr_minus_dq = {dr1_q[16], dr1_q} - {2'b0, dq1_q};
  // min(span, dr, dq) from three compares side by side
  assign r_match = (dr1_q[16:0] < {9'b0, cur_span}) ? dr1_q[7:0] : cur_span;
  assign q_match = (dq1_q < {8'b0, cur_span}) ? dq1_q[7:0] : cur_span;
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
  // The product is formed as two 16 by 8 halves that stage 4 adds, because
  // gamma reaches every PE of the row through its own buffer tree.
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
  reg [23:0] product_low3_q;
  reg [23:0] product_high3_q;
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
      gc3_q           <= gc2_q;
      product_low3_q  <= gamma * distance2_q[7:0];
      product_high3_q <= gamma * distance2_q[15:8];
      exponent3_q     <= exponent;
      mantissa3_q     <= normalized[15:10];
      match3_q        <= match2_q;
    end
  end

  // STAGE 4: LOG TABLE AND PENALTY SUM
  // The base score is chosen here so that stage 5 is a bare subtract. Its
  // upper and lower bits are equal in every PE of a row, and synthesis would
  // join them into one register that feeds twelve carry chains, so base4_q
  // is kept.
  wire [ 4:0] fraction;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] penalty;  // the rounding drops the low byte
  /* verilator lint_on UNUSEDSIGNAL */

  assign fraction = (exponent3_q >= 5'd7) ? LOG_MIDPOINT[mantissa3_q*5+:5] : LOG_EXACT[mantissa3_q*5+:5];
  assign penalty = {product_high3_q, 8'b0} + {8'b0, product_low3_q} + {16'b0, exponent3_q, 11'b0} +
      {20'b0, fraction, 7'b0} + ROUND_HALF;

  reg        valid4_q;
  reg [23:0] penalty4_q;
  (* keep *)
  reg [23:0] base4_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
    end else if (advance) begin
      valid4_q <= valid3_q;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      penalty4_q <= penalty[31:8];
      base4_q    <= gc3_q ? gc_base : {12'b0, match3_q, 4'b0};
    end
  end

  // STAGE 5: SUM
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
      score5_q <= {2'b0, base4_q} - {2'b0, penalty4_q};
    end
  end

  assign score_valid = valid5_q;
  assign score = score5_q;

endmodule

// Proof harness for hsl_spad_ring: an allocation never takes a live word.
module spad_ring_owner (
    input wire       clk,
    input wire       rst_n,
    input wire       alloc_valid,
    input wire       alloc_first,
    input wire [7:0] alloc_words,
    input wire       free_valid,
    input wire [7:0] free_words
);

  localparam [8:0] RING_WORDS = 9'd128;

  wire       alloc_ready;
  wire       alloc_overflow;
  wire [6:0] alloc_base;

  hsl_spad_ring u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_first   (alloc_first),
      .alloc_words   (alloc_words),
      .alloc_ready   (alloc_ready),
      .alloc_overflow(alloc_overflow),
      .alloc_base    (alloc_base),
      .free_valid    (free_valid),
      .free_words    (free_words)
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

  // LIVE WORDS
  // The harness keeps the live words as a start and a count. The row frees
  // only live words, oldest first.
  reg  [6:0] start_q;
  reg  [8:0] held_q;
  wire       take = alloc_ready && !alloc_overflow;
  wire [8:0] back = free_valid ? {1'b0, free_words} : 9'd0;

  always @(*) begin
    assume (back <= held_q);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 7'd0;
      held_q  <= 9'd0;
    end else begin
      start_q <= start_q + back[6:0];
      held_q  <= held_q - back + (take ? {1'b0, alloc_words} : 9'd0);
    end
  end

  // PROPERTIES
  // A taken block starts where the live words end and fits the free words.
  always @(posedge clk) begin
    if (live_q) begin
      assert (held_q <= RING_WORDS);
      if (take) begin
        assert (alloc_base == start_q + held_q[6:0]);
        assert (held_q + {1'b0, alloc_words} <= RING_WORDS);
      end
      if (alloc_valid && !alloc_overflow && held_q + {1'b0, alloc_words} <= RING_WORDS) begin
        assert (alloc_ready);
      end
    end
  end

endmodule

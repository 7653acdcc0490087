// Word ring of one PE row with per-item overflow detection.
module hsl_spad_ring (
    clk,
    rst_n,
    alloc_valid,
    alloc_first,
    alloc_words,
    alloc_ready,
    alloc_overflow,
    alloc_base,
    free_valid,
    free_words
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire alloc_first;
  input wire [HSL_SPAD_ALLOC_W-1:0] alloc_words;
  output wire alloc_ready;
  output wire alloc_overflow;
  output wire [HSL_SPAD_WORD_ADDR_W-1:0] alloc_base;
  input wire free_valid;
  input wire [HSL_SPAD_ALLOC_W-1:0] free_words;

  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer PTR_W = AW + 1;
  localparam [8:0] RING_WORDS = HSL_SPAD_REGION_WORDS[8:0];

  // Words are handed out in order from the head and come back in order at
  // the tail, so the live words are always [tail, head).
  reg  [PTR_W-1:0] head_q;
  reg  [PTR_W-1:0] tail_q;
  reg  [      7:0] item_words_q;

  // The free words of the ring and of the item are kept ready, so that an
  // allocation request reaches its ready through one compare each. Both
  // outcomes of the counts are formed beside the compares and the take only
  // selects between them, because the request arrives late from the row.
  reg  [      8:0] free_q;
  reg  [      8:0] item_room_q;
  wire             item_over;
  wire             ring_room;
  wire             alloc_take;
  wire [      8:0] back_words;
  wire [      8:0] free_kept;
  wire [      8:0] free_taken;
  wire [      8:0] item_room_first;
  wire [      8:0] item_room_next;

  assign item_over = alloc_first ? ({1'b0, alloc_words} > RING_WORDS) :
      ({1'b0, alloc_words} > item_room_q);
  assign ring_room = {1'b0, alloc_words} <= free_q;
  assign alloc_take = alloc_valid && !item_over && ring_room;
  assign back_words = free_valid ? {1'b0, free_words} : 9'd0;
  assign free_kept = free_q + back_words;
  assign free_taken = free_kept - {1'b0, alloc_words};
  assign item_room_first = RING_WORDS - {1'b0, alloc_words};
  assign item_room_next = item_room_q - {1'b0, alloc_words};

  assign alloc_ready = alloc_valid && (item_over || ring_room);
  assign alloc_overflow = item_over;
  assign alloc_base = head_q[AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= {PTR_W{1'b0}};
      tail_q       <= {PTR_W{1'b0}};
      item_words_q <= 8'd0;
      free_q       <= RING_WORDS;
      item_room_q  <= RING_WORDS;
    end else begin
      if (alloc_take) begin
        head_q       <= head_q + alloc_words[PTR_W-1:0];
        item_words_q <= (alloc_first ? 8'd0 : item_words_q) + alloc_words;
        item_room_q  <= alloc_first ? item_room_first : item_room_next;
      end
      if (free_valid) begin
        tail_q <= tail_q + free_words[PTR_W-1:0];
      end
      free_q <= alloc_take ? free_taken : free_kept;
    end
  end

endmodule

// Scratchpad words of a finished pass or of the item trailer, and the end cell of the item.
module hsl_pea_row_word (
    wbuf,
    q_len,
    p_len,
    links,
    origin,
    gap1,
    gap2,
    trail,
    end_base,
    end_pass,
    end_lane_q,
    item_words,
    words,
    end_hit,
    end_lane
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_spad_word.vh"
  `include "hsl_pea_bank.vh"
  `include "hsl_pea_row.vh"

  localparam integer PES = HSL_PE_PER_ROW;
  localparam integer OFF_W = HSL_OFFSET_W;
  localparam integer LEN_W = HSL_ITEM_ROW_LEN_W;
  localparam integer DIAG_W = HSL_PE_DIAG_W;
  localparam integer WBUF_W = HSL_PE_WBUF_W;
  localparam integer SOURCES = HSL_ROW_SOURCES;
  localparam integer SRC_MIS = HSL_ROW_SRC_MIS;
  localparam integer SRC_OPEN1 = HSL_ROW_SRC_OPEN1;
  localparam integer SRC_OPEN2 = HSL_ROW_SRC_OPEN2;
  localparam integer SRC_GAP1 = HSL_ROW_SRC_GAP1;
  localparam integer SRC_GAP2 = HSL_ROW_SRC_GAP2;

  input wire [WBUF_W*PES-1:0] wbuf;
  input wire [LEN_W-1:0] q_len;
  input wire [LEN_W-1:0] p_len;
  input wire [HSL_SLINK_W*SOURCES-1:0] links;
  input wire origin;  // the pass belongs to score 0
  input wire gap1;
  input wire gap2;
  input wire trail;
  input wire [HSL_SPAD_WORD_ADDR_W-1:0] end_base;
  input wire [HSL_STRAIL_PASS_W-1:0] end_pass;
  input wire [HSL_STRAIL_LANE_W-1:0] end_lane_q;
  input wire [HSL_STRAIL_WORDS_W-1:0] item_words;
  output reg [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W-1:0] words;
  output reg end_hit;
  output reg [HSL_STRAIL_LANE_W-1:0] end_lane;

  integer i;
  integer g;

  // END CELL
  wire signed [DIAG_W-1:0] k_end;

  assign k_end = $signed({2'b00, p_len}) - $signed({2'b00, q_len});

  always @(*) begin
    end_hit  = 1'b0;
    end_lane = {HSL_STRAIL_LANE_W{1'b0}};
    for (i = 0; i < PES; i = i + 1) begin
      if ($signed(
              wbuf[i*WBUF_W+HSL_PE_WBUF_DIAG_LSB+:DIAG_W]
          ) == k_end && $signed(
              wbuf[i*WBUF_W+HSL_PE_LANE_M_LSB+:OFF_W]
          ) == $signed(
              {4'd0, p_len}
          )) begin
        end_hit  = 1'b1;
        end_lane = i[HSL_STRAIL_LANE_W-1:0];
      end
    end
  end

  // TRAILER
  reg [HSL_SPAD_WORD_W-1:0] trail_word;

  always @(*) begin
    trail_word = {HSL_SPAD_WORD_W{1'b0}};
    trail_word[HSL_STRAIL_END_BASE_LSB+:HSL_SPAD_WORD_ADDR_W] = end_base;
    trail_word[HSL_STRAIL_END_PASS_LSB+:HSL_STRAIL_PASS_W] = end_pass;
    trail_word[HSL_STRAIL_END_LANE_LSB+:HSL_STRAIL_LANE_W] = end_lane_q;
    trail_word[HSL_STRAIL_WORDS_LSB+:HSL_STRAIL_WORDS_W] = item_words;
  end

  // REGION WORDS
  // One word per region, all written in the same cycle.
  reg     [HSL_SPAD_WORD_W-1:0] region_word;
  integer                       lane_lsb;

  always @(*) begin
    for (g = 0; g < HSL_SPAD_REGIONS; g = g + 1) begin
      region_word = {HSL_SPAD_WORD_W{1'b0}};
      if (g == HSL_SPAD_REGION_M) begin
        region_word[HSL_SWORD_MIS_LSB+:HSL_SLINK_W] = links[SRC_MIS*HSL_SLINK_W+:HSL_SLINK_W];
        region_word[HSL_SWORD_ORIGIN_BIT] = origin;
        region_word[HSL_SWORD_G1_BIT] = gap1;
        region_word[HSL_SWORD_G2_BIT] = gap2;
        lane_lsb = HSL_PE_LANE_M_LSB;
      end else if (g == HSL_SPAD_REGION_I1 || g == HSL_SPAD_REGION_D1) begin
        region_word[HSL_SWORD_OPEN_LSB+:HSL_SLINK_W] = links[SRC_OPEN1*HSL_SLINK_W+:HSL_SLINK_W];
        region_word[HSL_SWORD_EXT_LSB+:HSL_SLINK_W] = links[SRC_GAP1*HSL_SLINK_W+:HSL_SLINK_W];
        lane_lsb = (g == HSL_SPAD_REGION_I1) ? HSL_PE_LANE_INS1_LSB : HSL_PE_LANE_DEL1_LSB;
      end else begin
        region_word[HSL_SWORD_OPEN_LSB+:HSL_SLINK_W] = links[SRC_OPEN2*HSL_SLINK_W+:HSL_SLINK_W];
        region_word[HSL_SWORD_EXT_LSB+:HSL_SLINK_W] = links[SRC_GAP2*HSL_SLINK_W+:HSL_SLINK_W];
        lane_lsb = (g == HSL_SPAD_REGION_I2) ? HSL_PE_LANE_INS2_LSB : HSL_PE_LANE_DEL2_LSB;
      end
      for (i = 0; i < PES; i = i + 1) begin
        region_word[i*OFF_W+:OFF_W] = wbuf[i*WBUF_W+lane_lsb+:OFF_W];
      end
      if (trail) begin
        region_word = trail_word;
      end
      words[g*HSL_SPAD_WORD_W+:HSL_SPAD_WORD_W] = region_word;
    end
  end

endmodule

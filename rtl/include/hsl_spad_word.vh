// Side fields in the bits above the twelve offsets of a scratchpad word.

// SOURCE LINK
// Where the words of one source score sit and how its grid is shifted
// against the grid of the word that holds the link.
localparam integer HSL_SLINK_VALID_BIT = 0;
localparam integer HSL_SLINK_BASE_LSB = 1;
localparam integer HSL_SLINK_WORDS_LSB = 8;
localparam integer HSL_SLINK_WORDS_W = 8;
localparam integer HSL_SLINK_DQ_LSB = 16;
localparam integer HSL_SLINK_DQ_W = 8;
localparam integer HSL_SLINK_DR_LSB = 24;
localparam integer HSL_SLINK_DR_W = 4;
localparam integer HSL_SLINK_W = 28;

// WORD LAYOUT
localparam integer HSL_SWORD_OFFSETS_W = 192;
localparam integer HSL_SWORD_MIS_LSB = 192;  // M word: link to M at s-x
localparam integer HSL_SWORD_ORIGIN_BIT = 220;  // M word: score 0
localparam integer HSL_SWORD_G1_BIT = 221;  // M word: I1 and D1 exist at s
localparam integer HSL_SWORD_G2_BIT = 222;  // M word: I2 and D2 exist at s
localparam integer HSL_SWORD_OPEN_LSB = 192;  // gap word: link to M at s-o-e
localparam integer HSL_SWORD_EXT_LSB = 220;  // gap word: link to the gap at s-e

// ITEM TRAILER
// Written over the I1 word of score 0 when an alignment item ends.
localparam integer HSL_STRAIL_END_BASE_LSB = 192;
localparam integer HSL_STRAIL_END_PASS_LSB = 199;
localparam integer HSL_STRAIL_PASS_W = 8;
localparam integer HSL_STRAIL_END_LANE_LSB = 207;
localparam integer HSL_STRAIL_LANE_W = 4;
localparam integer HSL_STRAIL_WORDS_LSB = 211;
localparam integer HSL_STRAIL_WORDS_W = 8;

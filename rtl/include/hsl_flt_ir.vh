// Layouts of the filter's own tables in the lower half of the IR half.

// TABLE INDICES
localparam integer HSL_CHAIN_IDX_W = 12;  // chain index in the chain table
localparam integer HSL_CHAIN_CNT_W = 13;
localparam integer HSL_PAIR_CNT_W = 16;

// EDIT PASSES (listed bubbles, then searched pairs, each by gap class)
localparam integer HSL_FLT_PASSES = 8;
localparam integer HSL_FLT_PASS_W = 3;
localparam integer HSL_FLT_GAP_CLASS_W = 2;
localparam [31:0] HSL_FLT_GAP_CLASS_0 = 32'd1024;
localparam [31:0] HSL_FLT_GAP_CLASS_1 = 32'd256;
localparam [31:0] HSL_FLT_GAP_CLASS_2 = 32'd64;
localparam integer HSL_FLT_EDIT_PAIRS = 32;  // pair table of the result fold
localparam integer HSL_FLT_EDIT_TAGS = 64;  // path table, one entry per item in flight
localparam integer HSL_FLT_EDIT_TAG_W = 6;
localparam integer HSL_FLT_EDIT_CREDITS = HSL_GLB_RD_LAT + 4;  // per stream of the reader
localparam integer HSL_FLT_MAP_ENTRY_W = 4;  // path bit and pass of one pair word
localparam integer HSL_FLT_MAP_ENTRIES = 16;  // pair words per map word
localparam integer HSL_FLT_MAP_INDEX_W = 4;

// ANCHOR LINK (one word of the filter's link RAM per anchor)
localparam integer HSL_FLT_LINK_W = 61;
localparam integer HSL_FLT_LINK_PRED_VALID_BIT = 0;
localparam integer HSL_FLT_LINK_PRED_LSB = 1;
localparam integer HSL_FLT_LINK_R_END_LSB = 13;
localparam integer HSL_FLT_LINK_Q_END_LSB = 29;
localparam integer HSL_FLT_LINKS_PER_WORD = 4;  // link area of the IR half, 8 B per anchor

// ALIGNMENT WALK
localparam integer HSL_FLT_ALIGN_SLOTS = HSL_GLB_RD_LAT + 6;  // chains read ahead of the items
localparam integer HSL_FLT_ALIGN_BUF = 8;  // items in the pipeline and the item buffer

// CHAIN WORD (local chain, then graph chaining results)
localparam integer HSL_FLT_CW_G_LSB = 161;
localparam integer HSL_FLT_CW_GPRED_VALID_BIT = 185;
localparam integer HSL_FLT_CW_GPRED_LSB = 186;
localparam integer HSL_FLT_CW_BRIDGE_ADDR_LSB = 189;
localparam integer HSL_FLT_CW_BRIDGE_DIST_LSB = 205;
localparam integer HSL_FLT_CW_NEXT_VALID_BIT = 225;
localparam integer HSL_FLT_CW_NEXT_LSB = 226;
localparam integer HSL_FLT_CW_ON_BEST_BIT = 229;

// PAIR WORD
localparam integer HSL_FLT_PW_A_LSB = 0;
localparam integer HSL_FLT_PW_B_LSB = 12;
localparam integer HSL_FLT_PW_PATHS_LSB = 24;
localparam integer HSL_FLT_PW_TRUNC_BIT = 30;
localparam integer HSL_FLT_PW_BUBBLE_BIT = 31;
localparam integer HSL_FLT_PW_FIRST_ROW_LSB = 32;
localparam integer HSL_FLT_PW_REC_ADDR_LSB = 36;
localparam integer HSL_FLT_PW_DIST_LSB = 52;
localparam integer HSL_FLT_PW_Q_END_A_LSB = 72;
localparam integer HSL_FLT_PW_GAP_LSB = 104;
localparam integer HSL_FLT_PW_BEST_VALID_BIT = 136;
localparam integer HSL_FLT_PW_BEST_OVERFLOW_BIT = 137;
localparam integer HSL_FLT_PW_BEST_EDIT_LSB = 138;
localparam integer HSL_FLT_PW_BEST_DIST_LSB = 154;
localparam integer HSL_FLT_PW_BEST_RANK_LSB = 174;
localparam integer HSL_FLT_PW_BEST_ADDR_LSB = 179;
localparam integer HSL_FLT_PW_PASS_LSB = 195;
localparam integer HSL_FLT_PW_WORDS_LSB = 198;
localparam integer HSL_FLT_PW_LAST_ADDR_LSB = 222;

// RECORD AREA
localparam integer HSL_FLT_HEADER_WORDS = 2;
localparam integer HSL_FLT_ENTRIES_PER_WORD = 8;

// BUFFER PORT CLIENTS
localparam integer HSL_FLT_PORT_WB = 0;
localparam integer HSL_FLT_PORT_ANCHOR = 1;
localparam integer HSL_FLT_PORT_VERTEX = 2;
localparam integer HSL_FLT_PORT_CHAIN = 3;
localparam integer HSL_FLT_PORT_PAIR = 4;
localparam integer HSL_FLT_PORT_EMIT = 5;
localparam integer HSL_FLT_PORT_EDIT_UPDATE = 6;
localparam integer HSL_FLT_PORT_GC_SEND = 7;
localparam integer HSL_FLT_PORT_GC_RESULT = 8;
localparam integer HSL_FLT_PORT_ALIGN = 9;
localparam integer HSL_FLT_PORT_RUNS = 10;
localparam integer HSL_FLT_PORT_EDIT_PAIR = 11;
localparam integer HSL_FLT_PORTS = 12;

// Internal fields of the chaining datapath of hsl_pea.

// OPERATION IN THE PIPELINE
localparam integer HSL_CHN_OP_GC = 0;
localparam integer HSL_CHN_OP_LAST = 1;
localparam integer HSL_CHN_OP_START_MAX = 2;
localparam integer HSL_CHN_OP_INDEX = 3;
localparam integer HSL_CHN_OP_VERTEX = 15;
localparam integer HSL_CHN_OP_R_END = 31;
localparam integer HSL_CHN_OP_Q_END = 47;
localparam integer HSL_CHN_OP_SPAN = 79;
localparam integer HSL_CHN_OP_START = 87;
localparam integer HSL_CHN_OP_Q_START = 111;
localparam integer HSL_CHN_OP_R_START = 143;
localparam integer HSL_CHN_OP_FIRST = 159;  // first anchor of the vertex
localparam integer HSL_CHN_OP_W = 171;

// CHAIN STATE (chain start, count, q_start, r_start)
localparam integer HSL_CHN_CST_W = 73;
localparam integer HSL_CHN_CST_COUNT = 12;
localparam integer HSL_CHN_CST_Q_START = 25;
localparam integer HSL_CHN_CST_R_START = 57;

// FAR RANGE BOUND (signed)
localparam integer HSL_CHN_BOUND_W = 26;

// WINNER AND HISTORY
localparam integer HSL_CHN_WIN_SCORE = 0;
localparam integer HSL_CHN_WIN_PRED_VALID = 24;
localparam integer HSL_CHN_WIN_PRED = 25;
localparam integer HSL_CHN_WIN_STATE = 37;
localparam integer HSL_CHN_WIN_W = HSL_CHN_WIN_STATE + HSL_CHN_CST_W;
localparam integer HSL_CHN_HIST_W = 24 + HSL_CHN_CST_W;

// CONTROL STATES
localparam integer HSL_CHN_ST_W = 3;
localparam [2:0] HSL_CHN_ST_IDLE = 3'd0;
localparam [2:0] HSL_CHN_ST_LC = 3'd1;
localparam [2:0] HSL_CHN_ST_GC = 3'd2;
localparam [2:0] HSL_CHN_ST_DRAIN = 3'd3;
localparam [2:0] HSL_CHN_ST_FLUSH = 3'd4;
localparam [2:0] HSL_CHN_ST_FINISH = 3'd5;
localparam [2:0] HSL_CHN_ST_DONE = 3'd6;

// RESCAN STATES
localparam [2:0] HSL_CHN_RS_IDLE = 3'd0;
localparam [2:0] HSL_CHN_RS_MASK = 3'd1;
localparam [2:0] HSL_CHN_RS_WALK = 3'd2;
localparam [2:0] HSL_CHN_RS_FLUSH = 3'd3;
localparam [2:0] HSL_CHN_RS_DONE = 3'd4;
localparam [2:0] HSL_CHN_RS_PICK = 3'd5;

// FAR STORE ENTRY (one lane memory word)
localparam integer HSL_CHN_FAR_R_END = 0;
localparam integer HSL_CHN_FAR_Q_END = 16;
localparam integer HSL_CHN_FAR_SCORE = 48;
localparam integer HSL_CHN_FAR_W = 72;
localparam integer HSL_CHN_FAR_LANES = 16;
localparam integer HSL_CHN_FAR_ROWS = 64;
localparam integer HSL_CHN_SPREAD_MAX_Q = 0;  // row extent: largest q_end
localparam integer HSL_CHN_SPREAD_MIN_Q = 32;
localparam integer HSL_CHN_SPREAD_MAX_R = 64;
localparam integer HSL_CHN_SPREAD_MIN_R = 80;
localparam integer HSL_CHN_SPREAD_W = 96;
localparam integer HSL_CHN_RESCAN_FLUSH = 11;  // cycles from the last row read to the compare, less one

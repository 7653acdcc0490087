// Item states, lookback sources and bank slots of a PE row controller.

// WIDTHS
localparam integer HSL_ROW_SCORE_W = 16;
localparam integer HSL_ROW_QR_W = 12;  // extent as {q, r} with value 12q + r
localparam integer HSL_ROW_DELTA_W = 9;  // score distance of a source
localparam integer HSL_ROW_PASS_W = 8;
localparam integer HSL_ROW_WORDS_W = 8;  // words of one score in a region
localparam integer HSL_ROW_DQ_W = 10;  // signed whole-word shift of a source grid
localparam integer HSL_ROW_DR_W = 4;  // lane remainder of a source grid
localparam integer HSL_ROW_INDEX_W = 11;  // signed word index of a source read

// ITEM STATES
localparam integer HSL_ROW_STATE_W = 3;
localparam [HSL_ROW_STATE_W-1:0] HSL_ROW_ST_IDLE = 3'd0;
localparam [HSL_ROW_STATE_W-1:0] HSL_ROW_ST_LOOK = 3'd1;  // directory lookup of the sources
localparam [HSL_ROW_STATE_W-1:0] HSL_ROW_ST_EXTENT = 3'd2;
localparam [HSL_ROW_STATE_W-1:0] HSL_ROW_ST_ALLOC = 3'd3;
localparam [HSL_ROW_STATE_W-1:0] HSL_ROW_ST_PASS = 3'd4;  // rounds of the passes of a score
localparam [HSL_ROW_STATE_W-1:0] HSL_ROW_ST_TRAIL = 3'd5;
localparam [HSL_ROW_STATE_W-1:0] HSL_ROW_ST_END = 3'd6;

// LOOKBACK SOURCES
localparam integer HSL_ROW_SOURCES = 5;
localparam integer HSL_ROW_SRC_MIS = 0;  // M at s-x
localparam integer HSL_ROW_SRC_OPEN1 = 1;  // M at s-o1-e1
localparam integer HSL_ROW_SRC_OPEN2 = 2;  // M at s-o2-e2
localparam integer HSL_ROW_SRC_GAP1 = 3;  // I1 and D1 at s-e1
localparam integer HSL_ROW_SRC_GAP2 = 4;  // I2 and D2 at s-e2
localparam integer HSL_ROW_SRC_SEL_W = 3;
localparam [HSL_ROW_SRC_SEL_W-1:0] HSL_ROW_LOOK_DONE = 3'd5;

// SOURCE WINDOWS: one per M source and one per gap region
localparam integer HSL_ROW_ACCESSES = 7;
localparam integer HSL_ROW_ACC_MIS = 0;
localparam integer HSL_ROW_ACC_OPEN1 = 1;
localparam integer HSL_ROW_ACC_OPEN2 = 2;
localparam integer HSL_ROW_ACC_I1 = 3;
localparam integer HSL_ROW_ACC_D1 = 4;
localparam integer HSL_ROW_ACC_I2 = 5;
localparam integer HSL_ROW_ACC_D2 = 6;

// BANK SLOTS OF A ROUND
localparam integer HSL_ROW_SLOT_W = 3;
localparam [HSL_ROW_SLOT_W-1:0] HSL_ROW_SLOT_IDLE = 3'd0;
localparam [HSL_ROW_SLOT_W-1:0] HSL_ROW_SLOT_OPEN1 = 3'd1;  // M at s-o1-e1 and the gap words
localparam [HSL_ROW_SLOT_W-1:0] HSL_ROW_SLOT_OPEN2 = 3'd2;
localparam [HSL_ROW_SLOT_W-1:0] HSL_ROW_SLOT_MIS = 3'd3;
localparam [HSL_ROW_SLOT_W-1:0] HSL_ROW_SLOT_WRITE = 3'd4;  // the pass in the write bank
localparam [HSL_ROW_SLOT_W-1:0] HSL_ROW_SLOT_TRAIL = 3'd5;
localparam integer HSL_ROW_PROLOGUE_ROUNDS = 3;

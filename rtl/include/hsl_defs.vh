// Shared widths, codes and memory formats of the mapping block.

// BUS WIDTHS
localparam integer HSL_ADDR_W = 40;
localparam integer HSL_DATA_W = 256;
localparam integer HSL_STRB_W = 32;
localparam integer HSL_BEAT_BYTES = 32;
localparam integer HSL_BEAT_SHIFT = 5;
localparam integer HSL_AXI_ID_W = 4;
localparam integer HSL_AXI_LEN_W = 8;
localparam integer HSL_MAX_BURST_BEATS = 8;
localparam integer HSL_MAX_RD_OUTSTANDING = 16;
localparam integer HSL_MAX_WR_OUTSTANDING = 8;
localparam integer HSL_PAGE_SHIFT = 12;
localparam integer HSL_AXIL_ADDR_W = 12;
localparam integer HSL_AXIL_DATA_W = 32;
localparam integer HSL_AXIL_STRB_W = 4;
localparam integer HSL_AXI_SIZE_W = 3;
localparam integer HSL_AXI_BURST_W = 2;
localparam integer HSL_AXI_CACHE_W = 4;
localparam integer HSL_AXI_PROT_W = 3;
localparam integer HSL_AXI_RESP_W = 2;
localparam [2:0] HSL_AXI_SIZE_32B = 3'd5;
localparam [1:0] HSL_AXI_BURST_INCR = 2'b01;
localparam [1:0] HSL_RESP_OKAY = 2'b00;
localparam [1:0] HSL_RESP_EXOKAY = 2'b01;
localparam [1:0] HSL_RESP_SLVERR = 2'b10;
localparam [1:0] HSL_RESP_DECERR = 2'b11;

// MEMORIES
localparam integer HSL_RAM_FLOP_BITS = 4096;  // arrays up to this size stay as flops

// JOB SLOTS
localparam integer HSL_SLOT_W = 2;
localparam integer HSL_NUM_SLOTS = 3;

// GLOBAL BUFFER
localparam integer HSL_GLB_BANKS = 32;
localparam integer HSL_GLB_BANK_W = 5;
localparam integer HSL_GLB_ADDR_W = 16;  // field width, a build uses 5 + log2(bank depth) bits
localparam integer HSL_GLB_PORTS = 7;
localparam integer HSL_GLB_PORT_DMA_FILL = 0;
localparam integer HSL_GLB_PORT_DMA_SRC = 1;
localparam integer HSL_GLB_PORT_PEA = 2;
localparam integer HSL_GLB_PORT_GPF = 3;
localparam integer HSL_GLB_PORT_FEED_QUERY = 4;
localparam integer HSL_GLB_PORT_FEED_PATH = 5;
localparam integer HSL_GLB_PORT_TBK_FLT = 6;
localparam integer HSL_GLB_RD_LAT = 5;  // grant cycle to rvalid cycle
localparam integer HSL_GLB_GROUPS = 4;
localparam integer HSL_GLB_GROUP_W = 2;
localparam integer HSL_GLB_GROUP_BANKS = 8;
localparam integer HSL_GLB_GROUP_BANK_W = 3;

// Directions of the buffer ports, one bit per port
localparam [6:0] HSL_GLB_PORT_READS = 7'b1111110;
localparam [6:0] HSL_GLB_PORT_WRITES = 7'b1001001;
localparam integer HSL_GLB_READ_PORTS = 6;
localparam integer HSL_GLB_WRITE_PORTS = 3;
localparam integer HSL_GLB_WE_PORTS = 2;  // ports that read and write

// Place of a port in the read, write data and write enable buses
localparam integer HSL_GLB_RD_POS_DMA_SRC = 0;
localparam integer HSL_GLB_RD_POS_PEA = 1;
localparam integer HSL_GLB_RD_POS_GPF = 2;
localparam integer HSL_GLB_RD_POS_FEED_QUERY = 3;
localparam integer HSL_GLB_RD_POS_FEED_PATH = 4;
localparam integer HSL_GLB_RD_POS_TBK_FLT = 5;
localparam integer HSL_GLB_WR_POS_DMA_FILL = 0;
localparam integer HSL_GLB_WR_POS_GPF = 1;
localparam integer HSL_GLB_WR_POS_TBK_FLT = 2;
localparam integer HSL_GLB_WE_POS_GPF = 0;
localparam integer HSL_GLB_WE_POS_TBK_FLT = 1;

// PE ARRAY
localparam integer HSL_PE_PER_ROW = 12;
localparam integer HSL_ROW_ID_W = 4;

// SCORES
localparam integer HSL_SCORE_W = 24;
localparam integer HSL_SCORE_FRAC = 4;
localparam integer HSL_GAMMA_W = 16;
localparam integer HSL_GAMMA_FRAC = 12;
localparam integer HSL_GAP_W = 16;
localparam integer HSL_PEN_W = 8;
localparam integer HSL_DIST_W = 20;
localparam integer HSL_OFFSET_W = 16;
localparam integer HSL_MAPQ_W = 8;

// GRAPH AND TILE LIMITS
localparam integer HSL_VERTEX_W = 16;
localparam integer HSL_VERTEX_LEN_W = 11;
localparam integer HSL_MAX_VERTEX_LEN = 1024;
localparam integer HSL_ANCHOR_IDX_W = 12;
localparam integer HSL_ANCHOR_CNT_W = 13;
localparam integer HSL_MAX_ANCHORS = 4096;
localparam integer HSL_QPOS_W = 32;
localparam integer HSL_SPAN_W = 8;
localparam integer HSL_TILE_IDX_W = 16;
localparam integer HSL_KMAX = 4;
localparam integer HSL_K_W = 3;
localparam integer HSL_KGC_MAX = 8;
localparam integer HSL_KGC_W = 4;
localparam integer HSL_RMQ_DEPTH = 1024;
localparam integer HSL_RMQ_LATENCY = 14;  // query cycle to result cycle
localparam integer HSL_HEAP_DEPTH = 256;
localparam integer HSL_HEAP_OCC_W = 9;
localparam integer HSL_PATH_NODES = 4096;
localparam integer HSL_PATH_NODE_W = 12;
localparam integer HSL_BUBBLE_PATHS_MAX = 32;
localparam integer HSL_RANK_W = 5;  // path rank within a bubble or a search

// REQUEST CLASSES
localparam integer HSL_CLASS_W = 4;
localparam [3:0] HSL_CLASS_NONE = 4'd0;
localparam [3:0] HSL_CLASS_JOB_DESC = 4'd1;
localparam [3:0] HSL_CLASS_TILE_DESC = 4'd2;
localparam [3:0] HSL_CLASS_ANCHOR = 4'd3;
localparam [3:0] HSL_CLASS_QUERY = 4'd4;
localparam [3:0] HSL_CLASS_TOPOLOGY = 4'd5;
localparam [3:0] HSL_CLASS_RECORD = 4'd6;
localparam [3:0] HSL_CLASS_COMPLETION = 4'd7;
localparam [3:0] HSL_CLASS_CHECK = 4'd8;
localparam [3:0] HSL_CLASS_COMPUTE = 4'd9;
localparam integer HSL_NUM_CLASSES = 10;

// RECORD STATUS
localparam integer HSL_STATUS_W = 8;
localparam [7:0] HSL_REC_OK = 8'd0;
localparam [7:0] HSL_REC_CAPACITY = 8'd1;
localparam [7:0] HSL_REC_IR_OVERFLOW = 8'd2;
localparam [7:0] HSL_REC_BUS_ERROR = 8'd3;
localparam [7:0] HSL_REC_ABORTED = 8'd4;
localparam [7:0] HSL_REC_TRUNCATED = 8'd5;
localparam [7:0] HSL_REC_BAD_ANCHORS = 8'd6;
localparam [7:0] HSL_REC_BAD_TILE = 8'd7;

// RECORD FLAGS
localparam integer HSL_RFLAG_TRUNCATED = 0;
localparam integer HSL_RFLAG_OVERFLOW = 1;
localparam integer HSL_RFLAG_PATH_TRUNC = 2;
localparam integer HSL_RFLAG_UNMAPPED = 3;
localparam integer HSL_RFLAG_NO_SECOND = 4;

// JOB STATUS
localparam [7:0] HSL_JOB_OK = 8'd0;
localparam [7:0] HSL_JOB_TILE_ERRORS = 8'd1;
localparam [7:0] HSL_JOB_BUS_ERROR = 8'd3;
localparam [7:0] HSL_JOB_ABORTED = 8'd4;
localparam [7:0] HSL_JOB_BAD_DESC = 8'd8;

// ERROR CODES
localparam integer HSL_ERR_W = 8;
localparam [7:0] HSL_ERR_NONE = 8'h00;
localparam [7:0] HSL_ERR_K_RANGE = 8'h01;
localparam [7:0] HSL_ERR_SPLIT_SUM = 8'h02;
localparam [7:0] HSL_ERR_ZERO_SIZE = 8'h03;
localparam [7:0] HSL_ERR_ANCHOR_ORDER = 8'h04;
localparam [7:0] HSL_ERR_BIN_SIZE = 8'h05;
localparam [7:0] HSL_ERR_KGC_RANGE = 8'h06;
localparam [7:0] HSL_ERR_BIN_FORMAT = 8'h07;
localparam [7:0] HSL_ERR_ALIGN = 8'h08;
localparam [7:0] HSL_ERR_ANCHOR_COUNT = 8'h09;
localparam [7:0] HSL_ERR_PENALTY = 8'h0A;
localparam [7:0] HSL_ERR_RD_SLVERR = 8'h10;
localparam [7:0] HSL_ERR_RD_DECERR = 8'h11;
localparam [7:0] HSL_ERR_WR_SLVERR = 8'h12;
localparam [7:0] HSL_ERR_WR_DECERR = 8'h13;
localparam [7:0] HSL_ERR_CAPACITY = 8'h20;
localparam [7:0] HSL_ERR_IR_OVERFLOW = 8'h21;
localparam [7:0] HSL_ERR_TRUNCATED = 8'h22;
localparam [7:0] HSL_ERR_ABORTED = 8'h30;

// FATAL CODES
localparam [7:0] HSL_FATAL_NONE = 8'h00;
localparam [7:0] HSL_FATAL_SQ_READ = 8'h01;
localparam [7:0] HSL_FATAL_CQ_WRITE = 8'h02;

// CIGAR OPERATIONS
localparam integer HSL_CIGAR_OP_W = 4;
localparam integer HSL_CIGAR_LEN_W = 28;
localparam [3:0] HSL_CIGAR_I = 4'd1;
localparam [3:0] HSL_CIGAR_D = 4'd2;
localparam [3:0] HSL_CIGAR_S = 4'd4;
localparam [3:0] HSL_CIGAR_EQ = 4'd7;
localparam [3:0] HSL_CIGAR_X = 4'd8;

// PE ARRAY MODES
localparam integer HSL_MODE_W = 2;
localparam [1:0] HSL_MODE_CHAIN = 2'd0;
localparam [1:0] HSL_MODE_ALIGN = 2'd1;
localparam [1:0] HSL_MODE_EDIT = 2'd2;
localparam [1:0] HSL_MODE_IDLE = 2'd3;

// SCRATCHPAD
localparam integer HSL_SPAD_REGIONS = 5;
localparam integer HSL_SPAD_REGION_WORDS = 128;
localparam integer HSL_SPAD_REGION_SEL_W = 3;
localparam integer HSL_SPAD_ALLOC_W = 8;  // words of one allocation
localparam integer HSL_SPAD_WORD_ADDR_W = 7;
localparam integer HSL_SPAD_REGION_M = 0;
localparam integer HSL_SPAD_REGION_I1 = 1;
localparam integer HSL_SPAD_REGION_D1 = 2;
localparam integer HSL_SPAD_REGION_I2 = 3;
localparam integer HSL_SPAD_REGION_D2 = 4;
localparam integer HSL_SPAD_TBK_LAT = 4;  // walker request cycle to rvalid cycle
localparam integer HSL_SPAD_WORD_W = 256;
localparam integer HSL_TBK_GROUP_ROWS = 4;  // rows served by one traceback walker
localparam integer HSL_TBK_READS = 5;  // reads of one traceback step
localparam integer HSL_TBK_READ_SEL_W = 3;
localparam integer HSL_SPAD_FREE_W = 9;

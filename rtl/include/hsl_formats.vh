// Bit positions of the in-memory formats, little-endian within a 32 B beat.

// JOB DESCRIPTOR (64 B, two beats)
localparam integer HSL_JD_W = 512;
localparam integer HSL_JD_TAG_LSB = 0;
localparam integer HSL_JD_TAG_W = 32;
localparam integer HSL_JD_TILE_COUNT_LSB = 32;
localparam integer HSL_JD_TILE_COUNT_W = 16;
localparam integer HSL_JD_K_LSB = 48;
localparam integer HSL_JD_K_W = 8;
localparam integer HSL_JD_KGC_LSB = 56;
localparam integer HSL_JD_KGC_W = 8;
localparam integer HSL_JD_BIN_ADDR_LSB = 64;
localparam integer HSL_JD_BIN_SIZE_LSB = 128;
localparam integer HSL_JD_BIN_SIZE_W = 32;
localparam integer HSL_JD_BIN_GEN_LSB = 160;
localparam integer HSL_JD_BIN_GEN_W = 32;
localparam integer HSL_JD_TILE_TABLE_LSB = 192;
localparam integer HSL_JD_ANCHOR_BANKS_LSB = 256;
localparam integer HSL_JD_IR_BANKS_LSB = 264;
localparam integer HSL_JD_SEQ_BANKS_LSB = 272;
localparam integer HSL_JD_TOPO_BANKS_LSB = 280;
localparam integer HSL_JD_BANKS_W = 8;
localparam integer HSL_JD_GAMMA_LSB = 288;
localparam integer HSL_JD_MAX_GAP_LSB = 304;
localparam integer HSL_JD_X_LSB = 320;
localparam integer HSL_JD_O1_LSB = 328;
localparam integer HSL_JD_E1_LSB = 336;
localparam integer HSL_JD_O2_LSB = 344;
localparam integer HSL_JD_E2_LSB = 352;
localparam integer HSL_JD_THRESH_LSB = 360;
localparam integer HSL_JD_THRESH_W = 8;
localparam integer HSL_JD_RHO_C_LSB = 368;
localparam integer HSL_JD_RHO_P_LSB = 376;
localparam integer HSL_JD_MIN_SCORE_LSB = 384;
localparam integer HSL_JD_MIN_SCORE_W = 32;
localparam integer HSL_JD_SLACK_LSB = 416;
localparam integer HSL_JD_SLACK_W = 16;

// JOB CONTEXT (descriptor plus its submission-ring index)
localparam integer HSL_JCTX_SQ_INDEX_LSB = 512;
localparam integer HSL_JCTX_SQ_INDEX_W = 16;
localparam integer HSL_JCTX_W = 528;

// TILE DESCRIPTOR (32 B)
localparam integer HSL_TD_W = 256;
localparam integer HSL_TD_READ_ID_LSB = 0;
localparam integer HSL_TD_READ_ID_W = 32;
localparam integer HSL_TD_QUERY_LEN_LSB = 32;
localparam integer HSL_TD_QUERY_LEN_W = 32;
localparam integer HSL_TD_ANCHOR_ADDR_LSB = 64;
localparam integer HSL_TD_ANCHOR_COUNT_LSB = 104;
localparam integer HSL_TD_ANCHOR_COUNT_W = 13;
localparam integer HSL_TD_QUERY_ADDR_LSB = 128;
localparam integer HSL_TD_RESULT_ADDR_LSB = 192;
localparam integer HSL_TD_RESULT_CAP_LSB = 232;
localparam integer HSL_TD_RESULT_CAP_W = 24;

// ANCHOR (16 B)
localparam integer HSL_AN_W = 128;
localparam integer HSL_AN_VERTEX_LSB = 0;
localparam integer HSL_AN_R_END_LSB = 16;
localparam integer HSL_AN_R_END_W = 16;
localparam integer HSL_AN_Q_END_LSB = 32;
localparam integer HSL_AN_SPAN_LSB = 64;
localparam integer HSL_AN_FLAGS_LSB = 72;
localparam integer HSL_AN_FLAGS_W = 8;

// BIN IMAGE HEADER (64 B, two words)
localparam [31:0] HSL_BIN_MAGIC = 32'h424C_5348;
localparam integer HSL_BH_MAGIC_LSB = 0;
localparam integer HSL_BH_VERTEX_COUNT_LSB = 32;
localparam integer HSL_BH_BUBBLE_COUNT_LSB = 48;
localparam integer HSL_BH_EDGE_COUNT_LSB = 64;
localparam integer HSL_BH_VERTEX_OFF_LSB = 96;
localparam integer HSL_BH_EDGE_OFF_LSB = 128;
localparam integer HSL_BH_BUBBLE_OFF_LSB = 160;
localparam integer HSL_BH_PATHS_OFF_LSB = 192;
localparam integer HSL_BH_SEQ_OFF_LSB = 224;
localparam integer HSL_BH_BUBBLE_INDEX_OFF_LSB = 256;
localparam integer HSL_BH_WORDS = 2;
localparam integer HSL_BH_FIELD_W = 32;

// VERTEX ENTRY (8 B)
localparam integer HSL_VX_W = 64;
localparam integer HSL_VX_SEQ_BASE_LSB = 0;
localparam integer HSL_VX_SEQ_BASE_W = 24;
localparam integer HSL_VX_DEGREE_LSB = 24;
localparam integer HSL_VX_DEGREE_W = 8;
localparam integer HSL_VX_LENGTH_LSB = 32;
localparam integer HSL_VX_LENGTH_W = 16;
localparam integer HSL_VX_EDGE_START_LSB = 48;
localparam integer HSL_VX_EDGE_START_W = 16;

// EDGE ENTRY (4 B)
localparam integer HSL_EDGE_W = 32;
localparam integer HSL_EDGE_DST_LSB = 0;
localparam integer HSL_EDGE_LENGTH_LSB = 16;
localparam integer HSL_EDGE_LENGTH_W = 16;
localparam integer HSL_EDGES_PER_WORD = 8;
localparam integer HSL_EDGE_WORD_W = 13;  // adjacency word number of an edge index

// BUBBLE ENTRY (16 B)
localparam integer HSL_BB_W = 128;
localparam integer HSL_BB_ENTRY_LSB = 0;
localparam integer HSL_BB_EXIT_LSB = 16;
localparam integer HSL_BB_PATH_COUNT_LSB = 32;
localparam integer HSL_BB_FIRST_ROW_LSB = 40;
localparam integer HSL_BB_PATHS_OFF_LSB = 64;
localparam integer HSL_BB_PATHS_OFF_W = 32;
localparam integer HSL_BB_PER_WORD = 2;

// BUBBLE INDEX ENTRY (2 B, one per vertex, 0 or 1 + bubble table word)
localparam integer HSL_BIDX_W = 16;
localparam integer HSL_BIDX_PER_WORD = 16;

// PACKED SEQUENCE
localparam integer HSL_BASE_W = 2;
localparam integer HSL_BASES_PER_BEAT = 128;

// RESULT RECORD HEADER (64 B, two beats)
localparam integer HSL_RH_W = 512;
localparam integer HSL_RH_READ_ID_LSB = 0;
localparam integer HSL_RH_STATUS_LSB = 32;
localparam integer HSL_RH_FLAGS_LSB = 40;
localparam integer HSL_RH_MAPQ_LSB = 48;
localparam integer HSL_RH_SCORE_LSB = 64;
localparam integer HSL_RH_SECOND_LSB = 96;
localparam integer HSL_RH_QUERY_START_LSB = 128;
localparam integer HSL_RH_QUERY_END_LSB = 160;
localparam integer HSL_RH_PATH_COUNT_LSB = 192;
localparam integer HSL_RH_CIGAR_COUNT_LSB = 224;
localparam integer HSL_RH_COUNT_W = 32;
localparam integer HSL_RH_PENALTY_LSB = 256;
localparam integer HSL_RH_PENALTY_W = 32;
localparam integer HSL_RH_CHAIN_COUNT_LSB = 288;
localparam integer HSL_RH_CHAIN_COUNT_W = 16;
localparam integer HSL_RH_ITEM_COUNT_LSB = 304;
localparam integer HSL_RH_REF_START_LSB = 320;
localparam integer HSL_RH_REF_END_LSB = 336;
localparam integer HSL_RH_JOB_TAG_LSB = 352;
localparam integer HSL_RH_TILE_INDEX_LSB = 384;
localparam integer HSL_RH_BYTES = 64;
localparam integer HSL_REC_PATH_ENTRY_BYTES = 4;
localparam integer HSL_REC_CIGAR_ENTRY_BYTES = 4;
localparam integer HSL_REC_FILL_W = 3;  // 4 B entries already in a record word

// COMPLETION ENTRY (32 B)
localparam integer HSL_CE_W = 256;
localparam integer HSL_CE_JOB_TAG_LSB = 0;
localparam integer HSL_CE_STATUS_LSB = 32;
localparam integer HSL_CE_ERR_CODE_LSB = 40;
localparam integer HSL_CE_ERR_CLASS_LSB = 48;
localparam integer HSL_CE_PHASE_BIT = 56;
localparam integer HSL_CE_FIRST_FAILED_LSB = 64;
localparam integer HSL_CE_TILES_DONE_LSB = 96;
localparam integer HSL_CE_TILES_FAILED_LSB = 128;
localparam integer HSL_CE_BYTES_LSB = 160;
localparam integer HSL_CE_SQ_INDEX_LSB = 192;
localparam [31:0] HSL_CE_NO_FAILED_TILE = 32'hFFFF_FFFF;

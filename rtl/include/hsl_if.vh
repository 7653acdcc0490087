// Payload layouts of the streams between units.

// DMA READ AND WRITE REQUEST
localparam integer HSL_DREQ_ADDR_LSB = 0;
localparam integer HSL_DREQ_BYTES_LSB = 40;
localparam integer HSL_DREQ_BYTES_W = 24;
localparam integer HSL_DREQ_CLASS_LSB = 64;
localparam integer HSL_DREQ_SLOT_LSB = 68;
localparam integer HSL_DREQ_TAG_LSB = 70;
localparam integer HSL_DREQ_TAG_W = 4;
localparam integer HSL_DREQ_GLB_LSB = 74;
localparam integer HSL_DREQ_W = 90;

// DMA REQUEST DONE
localparam integer HSL_DDONE_TAG_LSB = 0;
localparam integer HSL_DDONE_RESP_LSB = 4;
localparam integer HSL_DDONE_CLASS_LSB = 6;
localparam integer HSL_DDONE_SLOT_LSB = 10;
localparam integer HSL_DDONE_W = 12;

// DMA CLIENTS
localparam integer HSL_DMA_RD_CLIENTS = 4;
localparam integer HSL_DMA_RD_CMD = 0;
localparam integer HSL_DMA_RD_TILE_DESC = 1;
localparam integer HSL_DMA_RD_LOAD = 2;
localparam integer HSL_DMA_RD_PREFETCH = 3;
localparam integer HSL_DMA_RD_BEAT_CLIENTS = 2;  // command and tile descriptors, beats out
localparam integer HSL_DMA_RD_FILL_CLIENTS = 2;  // load and prefetch, filled into the buffer
localparam integer HSL_DMA_WR_CLIENTS = 2;
localparam integer HSL_DMA_WR_CMD = 0;
localparam integer HSL_DMA_WR_RECORD = 1;

// TILE RESULT (to hsl_cmd)
localparam integer HSL_TRES_SLOT_LSB = 0;
localparam integer HSL_TRES_INDEX_LSB = 2;
localparam integer HSL_TRES_STATUS_LSB = 18;
localparam integer HSL_TRES_ERR_CODE_LSB = 26;
localparam integer HSL_TRES_ERR_CLASS_LSB = 34;
localparam integer HSL_TRES_BYTES_LSB = 38;
localparam integer HSL_TRES_W = 70;

// JOB RESULT (to hsl_cmd)
localparam integer HSL_JRES_SLOT_LSB = 0;
localparam integer HSL_JRES_STATUS_LSB = 2;
localparam integer HSL_JRES_ERR_CODE_LSB = 10;
localparam integer HSL_JRES_ERR_CLASS_LSB = 18;
localparam integer HSL_JRES_W = 22;

// TILE CONTEXT (carried with a tile through Load, Execute and Writeback)
localparam integer HSL_TCTX_SLOT_LSB = 0;
localparam integer HSL_TCTX_INDEX_LSB = 2;
localparam integer HSL_TCTX_READ_ID_LSB = 18;
localparam integer HSL_TCTX_ANCHORS_LSB = 50;
localparam integer HSL_TCTX_QUERY_LEN_LSB = 63;
localparam integer HSL_TCTX_RESULT_ADDR_LSB = 95;
localparam integer HSL_TCTX_RESULT_CAP_LSB = 135;
localparam integer HSL_TCTX_ANCHOR_BASE_LSB = 159;
localparam integer HSL_TCTX_IR_BASE_LSB = 175;
localparam integer HSL_TCTX_IR_WORDS_LSB = 191;
localparam integer HSL_TCTX_SEQ_BASE_LSB = 207;
localparam integer HSL_TCTX_TOPO_BASE_LSB = 223;
localparam integer HSL_TCTX_PARITY_BIT = 239;
localparam integer HSL_TCTX_TOPO_HALF_BIT = 240;
localparam integer HSL_TCTX_W = 241;
// A header-only tile never runs, so its topology base carries the load error instead.
localparam integer HSL_TCTX_LOAD_CODE_LSB = 223;
localparam integer HSL_TCTX_LOAD_CLASS_LSB = 231;

// EXECUTE OPERATIONS (hsl_seq to the compute units)
localparam integer HSL_OP_W = 3;
localparam [2:0] HSL_OP_LC = 3'd0;
localparam [2:0] HSL_OP_GC = 3'd1;
localparam [2:0] HSL_OP_EDIT = 3'd2;
localparam [2:0] HSL_OP_ALIGN = 3'd3;
localparam [2:0] HSL_OP_WRITEBACK = 3'd4;
localparam [2:0] HSL_OP_RELEASE = 3'd5;
localparam integer HSL_XCMD_OP_LSB = 0;
localparam integer HSL_XCMD_TCTX_LSB = 3;
localparam integer HSL_XCMD_STATUS_LSB = 244;  // record status of a header-only writeback
localparam integer HSL_XCMD_W = 252;

// RANGE KEYS (per anchor to hsl_rmq, range maxima back)
localparam integer HSL_RKEY_A_LSB = 0;  // f, unsigned
localparam integer HSL_RKEY_B_LSB = 24;  // f - (r_end << 4), signed
localparam integer HSL_RKEY_C_LSB = 49;  // f - (q_end << 4) clamped, signed
localparam integer HSL_RKEY_A_W = 24;
localparam integer HSL_RKEY_BC_W = 25;
localparam integer HSL_RKEY_W = 74;

// ANCHOR RESULT (hsl_pea to hsl_flt)
localparam integer HSL_ARES_INDEX_LSB = 0;
localparam integer HSL_ARES_SCORE_LSB = 12;
localparam integer HSL_ARES_PRED_VALID_BIT = 36;
localparam integer HSL_ARES_PRED_LSB = 37;
localparam integer HSL_ARES_VERTEX_LSB = 49;
localparam integer HSL_ARES_R_END_LSB = 65;
localparam integer HSL_ARES_Q_END_LSB = 81;
localparam integer HSL_ARES_W = 113;

// LOCAL CHAIN
localparam integer HSL_CHAIN_VERTEX_LSB = 0;
localparam integer HSL_CHAIN_SCORE_LSB = 16;
localparam integer HSL_CHAIN_Q_START_LSB = 40;
localparam integer HSL_CHAIN_Q_END_LSB = 72;
localparam integer HSL_CHAIN_R_START_LSB = 104;
localparam integer HSL_CHAIN_R_END_LSB = 120;
localparam integer HSL_CHAIN_COUNT_LSB = 136;
localparam integer HSL_CHAIN_END_ANCHOR_LSB = 149;
localparam integer HSL_CHAIN_W = 161;

// GRAPH CHAINING ITEM (hsl_flt to hsl_pea)
localparam integer HSL_GCAND_VALID_BIT = 0;
localparam integer HSL_GCAND_D_LSB = 1;
localparam integer HSL_GCAND_D_W = 16;
localparam integer HSL_GCAND_W = 17;
localparam integer HSL_GCI_INDEX_LSB = 0;
localparam integer HSL_GCI_SCORE_LSB = 12;
localparam integer HSL_GCI_LAST_BIT = 36;
localparam integer HSL_GCI_CAND_LSB = 37;
localparam integer HSL_GCI_W = 173;

// GRAPH CHAINING RESULT (hsl_pea to hsl_flt)
localparam integer HSL_GCR_INDEX_LSB = 0;
localparam integer HSL_GCR_SCORE_LSB = 12;
localparam integer HSL_GCR_PRED_VALID_BIT = 36;
localparam integer HSL_GCR_PRED_LSB = 37;
localparam integer HSL_GCR_LAST_BIT = 40;
localparam integer HSL_GCR_W = 41;

// PAIR RESULT (hsl_gpf to hsl_flt)
localparam integer HSL_PAIR_B_LSB = 0;
localparam integer HSL_PAIR_A_LSB = 12;
localparam integer HSL_PAIR_PATHS_LSB = 24;
localparam integer HSL_PAIR_PATHS_W = 6;
localparam integer HSL_PAIR_TRUNC_BIT = 30;
localparam integer HSL_PAIR_BUBBLE_BIT = 31;
localparam integer HSL_PAIR_FIRST_ROW_LSB = 32;
localparam integer HSL_PAIR_REC_ADDR_LSB = 36;
localparam integer HSL_PAIR_DIST_LSB = 52;
localparam integer HSL_PAIR_Q_END_A_LSB = 72;
localparam integer HSL_PAIR_Q_START_B_LSB = 104;
localparam integer HSL_PAIR_WORDS_LSB = 136;  // length codes of records 0 to 3
localparam integer HSL_PAIR_LAST_ADDR_LSB = 160;
localparam integer HSL_PAIR_W = 176;
localparam integer HSL_PAIR_CODES = 4;

// PATH RECORD IN THE IR HALF (header word, then four vertex entries per word)
localparam integer HSL_PREC_DIST_LSB = 0;
localparam integer HSL_PREC_VERTICES_LSB = 20;
localparam integer HSL_PREC_RANK_LSB = 36;
localparam integer HSL_PREC_B_LSB = 41;
localparam integer HSL_PREC_A_LSB = 53;
localparam integer HSL_PREC_TRUNC_BIT = 65;
localparam integer HSL_PREC_NEXT_LSB = 66;
localparam integer HSL_PREC_WORDS_LSB = 82;  // length codes of records 4 to 30 of the pair
localparam integer HSL_PREC_CODE_W = 6;  // record words less 2
localparam integer HSL_PREC_CODES = 27;
localparam integer HSL_PENT_VERTEX_LSB = 0;
localparam integer HSL_PENT_SEQ_BASE_LSB = 16;
localparam integer HSL_PENT_SEQ_BASE_W = 24;
localparam integer HSL_PENT_SEQ_LEN_LSB = 40;
localparam integer HSL_PENT_W = 64;
localparam integer HSL_PATH_MAX_VERTICES = 256;
localparam integer HSL_PATH_COUNT_W = 9;  // vertex count of a path, 0 to HSL_PATH_MAX_VERTICES
localparam integer HSL_PATH_POS_W = 8;  // vertex position in a path

// ALIGNMENT AND EDIT-DISTANCE ITEM (hsl_flt to hsl_seq to a PE row)
localparam integer HSL_ITEM_ID_LSB = 0;
localparam integer HSL_ITEM_ID_W = 16;  // item ID, also item and penalty counts
localparam integer HSL_ITEM_EDIT_BIT = 16;
localparam integer HSL_ITEM_Q_START_LSB = 17;
localparam integer HSL_ITEM_Q_LEN_LSB = 49;
localparam integer HSL_ITEM_LEN_W = 20;  // a side as long as a graph distance
localparam integer HSL_ITEM_P_LEN_LSB = 69;
localparam integer HSL_ITEM_PATH_ADDR_LSB = 89;
localparam integer HSL_ITEM_USE_PATH_BIT = 105;
localparam integer HSL_ITEM_REF_BASE_LSB = 106;
localparam integer HSL_ITEM_REF_BASE_W = 24;
localparam integer HSL_ITEM_FIRST_ROW_LSB = 130;
localparam integer HSL_ITEM_FIRST_ROW_W = 4;
localparam integer HSL_ITEM_ROWS_LSB = 134;
localparam integer HSL_ITEM_ROWS_W = 5;  // block size of a bubble's paths
localparam integer HSL_ITEM_RANK_LSB = 139;
localparam integer HSL_ITEM_RANK_W = 5;
localparam integer HSL_ITEM_PAIR_LSB = 144;
localparam integer HSL_ITEM_PAIR_W = 12;
localparam integer HSL_ITEM_SLOT_LSB = 156;
localparam integer HSL_ITEM_PARITY_BIT = 158;
localparam integer HSL_ITEM_LAST_BIT = 159;
localparam integer HSL_ITEM_W = 160;
localparam integer HSL_ITEM_MAX_BASES = 2048;
// A row and a traceback walk hold a side in 12 bits, because an item with a
// side over HSL_ITEM_MAX_BASES is never computed.
localparam integer HSL_ITEM_ROW_LEN_W = 12;
localparam integer HSL_SBUF_ADDR_W = 4;  // words of one side of a sequence slot

// EDIT-DISTANCE RESULT (hsl_pea to hsl_flt)
localparam integer HSL_EDR_ID_LSB = 0;
localparam integer HSL_EDR_PAIR_LSB = 16;
localparam integer HSL_EDR_RANK_LSB = 28;
localparam integer HSL_EDR_DIST_LSB = 33;
localparam integer HSL_EDR_OVERFLOW_BIT = 49;
localparam integer HSL_EDR_W = 50;

// ALIGNMENT END (a PE row to hsl_tbk)
localparam integer HSL_AEND_ID_LSB = 0;
localparam integer HSL_AEND_ROW_LSB = 16;
localparam integer HSL_AEND_SCORE_LSB = 20;
localparam integer HSL_AEND_OVERFLOW_BIT = 36;
localparam integer HSL_AEND_Q_LEN_LSB = 37;
localparam integer HSL_AEND_P_LEN_LSB = 57;
localparam integer HSL_AEND_LAST_BIT = 77;
localparam integer HSL_AEND_W = 78;

// CIGAR RUN (hsl_tbk to hsl_flt)
localparam integer HSL_CRUN_OP_LSB = 0;
localparam integer HSL_CRUN_LEN_LSB = 4;
localparam integer HSL_CRUN_ITEM_LSB = 32;
localparam integer HSL_CRUN_ITEM_END_BIT = 48;
localparam integer HSL_CRUN_TILE_END_BIT = 49;
localparam integer HSL_CRUN_W = 50;

// ITEM PENALTY (hsl_tbk to hsl_flt)
localparam integer HSL_IPEN_ID_LSB = 0;
localparam integer HSL_IPEN_PENALTY_LSB = 16;
localparam integer HSL_IPEN_PENALTY_W = 32;
localparam integer HSL_IPEN_OVERFLOW_BIT = 48;
localparam integer HSL_IPEN_W = 49;

// PERFORMANCE EVENTS (into hsl_prf)
localparam integer HSL_PEV_W = 16;

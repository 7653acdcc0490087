// Fields of the PE banks and of the ports between the array and its controllers.

// WIDTHS
localparam integer HSL_PE_DIAG_W = 14;  // signed diagonal of a lane
localparam integer HSL_PE_POS_W = 18;  // signed query position, offset plus two bits
localparam integer HSL_PE_PRED_W = 64;  // predecessor: vertex, r_end, q_end
localparam integer HSL_PE_SCORE_W = 26;  // transition score out of stage 5
localparam integer HSL_PE_SRC_W = 96;
localparam integer HSL_PE_LANE_W = 112;
localparam integer HSL_PE_WBUF_W = 94;
localparam integer HSL_PE_ANCHOR_W = 65;  // graph chaining flag and predecessor fields

// OWNER COPIES OF A PE: one per shared operator group and bank
localparam integer HSL_PE_OWN_SUB = 0;  // subtractors 0 to 4
localparam integer HSL_PE_OWN_INC = 5;
localparam integer HSL_PE_OWN_CMP = 6;  // comparators 0 to 3
localparam integer HSL_PE_OWN_MAX = 10;
localparam integer HSL_PE_OWN_SRC = 11;
localparam integer HSL_PE_OWN_LANE = 12;
localparam integer HSL_PE_OWN_WBUF = 13;
localparam integer HSL_PE_OWN_CTRL = 14;
localparam integer HSL_PE_OWN_COPIES = 15;

// SOURCE BANK: wavefront sources of one pass
localparam integer HSL_PE_SRC_MIS_LSB = 0;
localparam integer HSL_PE_SRC_INS1_LSB = 16;
localparam integer HSL_PE_SRC_DEL1_LSB = 32;
localparam integer HSL_PE_SRC_INS2_LSB = 48;
localparam integer HSL_PE_SRC_DEL2_LSB = 64;
localparam integer HSL_PE_SRC_DIAG_LSB = 80;
localparam integer HSL_PE_SRC_LANE_ON_BIT = 94;
localparam integer HSL_PE_SRC_ORIGIN_BIT = 95;

// PREDECESSOR: low bits of the source bank in chaining mode
localparam integer HSL_PE_PRED_VERTEX_LSB = 0;
localparam integer HSL_PE_PRED_R_END_LSB = 16;
localparam integer HSL_PE_PRED_Q_END_LSB = 32;

// ANCHOR OF A ROW: flag first, then the predecessor fields
localparam integer HSL_PE_ANCHOR_GC_BIT = 0;
localparam integer HSL_PE_ANCHOR_PRED_LSB = 1;

// LANE BANK: five components, diagonal and query position, or chaining
// stages 1, 2 and 4
localparam integer HSL_PE_LANE_M_LSB = 0;
localparam integer HSL_PE_LANE_INS1_LSB = 16;
localparam integer HSL_PE_LANE_DEL1_LSB = 32;
localparam integer HSL_PE_LANE_INS2_LSB = 48;
localparam integer HSL_PE_LANE_DEL2_LSB = 64;
localparam integer HSL_PE_LANE_DIAG_LSB = 80;
localparam integer HSL_PE_LANE_QUERY_LSB = 94;
localparam integer HSL_PE_S1_GC_BIT = 0;
localparam integer HSL_PE_S1_DR_LSB = 1;
localparam integer HSL_PE_S1_DQ_FITS_BIT = 18;
localparam integer HSL_PE_S1_DQ_LSB = 19;
localparam integer HSL_PE_S2_GC_BIT = 35;
localparam integer HSL_PE_S2_DISTANCE_LSB = 36;
localparam integer HSL_PE_S2_MATCH_LSB = 52;
localparam integer HSL_PE_S4_PENALTY_LSB = 60;
localparam integer HSL_PE_S4_BASE_LSB = 84;

// WRITE BANK: the finished pass (components as in the lane bank, then the
// diagonal), or chaining stages 3 and 5
localparam integer HSL_PE_WBUF_DIAG_LSB = 80;
localparam integer HSL_PE_S3_GC_BIT = 0;
localparam integer HSL_PE_S3_LOW_LSB = 1;
localparam integer HSL_PE_S3_HIGH_LSB = 25;
localparam integer HSL_PE_S3_EXPONENT_LSB = 49;
localparam integer HSL_PE_S3_MANTISSA_LSB = 54;
localparam integer HSL_PE_S3_MATCH_LSB = 60;
localparam integer HSL_PE_S5_SCORE_LSB = 68;

// SCORE DIRECTORY ENTRY OF A ROW: one per score at which M exists
localparam integer HSL_ROW_DIR_SCORE_LSB = 0;
localparam integer HSL_ROW_DIR_H_LSB = 16;
localparam integer HSL_ROW_DIR_G1_BIT = 28;
localparam integer HSL_ROW_DIR_HID1_LSB = 29;
localparam integer HSL_ROW_DIR_G2_BIT = 41;
localparam integer HSL_ROW_DIR_HID2_LSB = 42;
localparam integer HSL_ROW_DIR_BASE_LSB = 54;
localparam integer HSL_ROW_DIR_W = 61;

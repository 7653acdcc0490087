// Word packing shared by the unit testbenches of the array, the rows and traceback.

package hsl_unit_pkg;
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_bank.vh"

  localparam int SBUF_BASES = 128;  // bases per sequence-buffer word
  localparam int SBUF_WORDS = 16;  // words of one side of a slot
  localparam int LEN_MAX = (1 << HSL_ITEM_LEN_W) - 1;  // largest item length field
  localparam int CRUN_LEN_W = HSL_CRUN_ITEM_LSB - HSL_CRUN_LEN_LSB;  // CIGAR run length field

  // JOB CONTEXT
  // Penalties and chaining settings of one job slot, every other field zero.
  function automatic logic [HSL_JCTX_W-1:0] job_context(int x, int o1, int e1, int o2, int e2,
                                                        int gamma = 0, int max_gap = 0);
    logic [HSL_JCTX_W-1:0] word = '0;
    word[HSL_JD_GAMMA_LSB+:16] = 16'(gamma);
    word[HSL_JD_MAX_GAP_LSB+:16] = 16'(max_gap);
    word[HSL_JD_X_LSB+:8] = 8'(x);
    word[HSL_JD_O1_LSB+:8] = 8'(o1);
    word[HSL_JD_E1_LSB+:8] = 8'(e1);
    word[HSL_JD_O2_LSB+:8] = 8'(o2);
    word[HSL_JD_E2_LSB+:8] = 8'(e2);
    return word;
  endfunction

  // EXECUTE COMMANDS
  // An operation with the fields of its tile context that the rows and traceback read.
  function automatic logic [HSL_XCMD_W-1:0] xcmd_word(int op, int slot, int anchors = 0,
                                                      int anchor_base = 0);
    logic [HSL_XCMD_W-1:0] word = '0;
    word[HSL_XCMD_OP_LSB+:HSL_OP_W] = HSL_OP_W'(op);
    word[HSL_XCMD_TCTX_LSB+HSL_TCTX_SLOT_LSB+:2] = 2'(slot);
    word[HSL_XCMD_TCTX_LSB+HSL_TCTX_ANCHORS_LSB+:HSL_TD_ANCHOR_COUNT_W] =
        HSL_TD_ANCHOR_COUNT_W'(anchors);
    word[HSL_XCMD_TCTX_LSB+HSL_TCTX_ANCHOR_BASE_LSB+:16] = 16'(anchor_base);
    return word;
  endfunction

  // SEQUENCE BUFFER
  function automatic int sbuf_words(int bases);
    int words = (bases + SBUF_BASES - 1) / SBUF_BASES;
    return (words > SBUF_WORDS) ? SBUF_WORDS : words;
  endfunction

  // Word w of one side, two bits per base from the lowest.
  function automatic logic [255:0] sbuf_word(byte unsigned bases[$], int w);
    logic [255:0] data = '0;
    for (int b = 0; b < SBUF_BASES; b++)
    if (w * SBUF_BASES + b < bases.size()) data[b*2+:2] = bases[w*SBUF_BASES+b][1:0];
    return data;
  endfunction

  // ITEMS
  function automatic logic [HSL_ITEM_LEN_W-1:0] item_length(int bases);
    return HSL_ITEM_LEN_W'((bases > LEN_MAX) ? LEN_MAX : bases);
  endfunction

  // An item of a row's own sequence slot. The pair and rank fields come back with an
  // edit-distance result, so the testbenches fill them from the ID.
  function automatic logic [HSL_ITEM_W-1:0] item_word(
      int id, bit edit, int q_len, int p_len, int slot, bit last, int rank = -1, int pair = -1);
    logic [HSL_ITEM_W-1:0] word = '0;
    word[HSL_ITEM_ID_LSB+:HSL_ITEM_ID_W] = HSL_ITEM_ID_W'(id);
    word[HSL_ITEM_EDIT_BIT] = edit;
    word[HSL_ITEM_Q_LEN_LSB+:HSL_ITEM_LEN_W] = item_length(q_len);
    word[HSL_ITEM_P_LEN_LSB+:HSL_ITEM_LEN_W] = item_length(p_len);
    word[HSL_ITEM_RANK_LSB+:5] = 5'((rank < 0) ? id : rank);
    word[HSL_ITEM_PAIR_LSB+:12] = 12'((pair < 0) ? id : pair);
    word[HSL_ITEM_SLOT_LSB+:2] = 2'(slot);
    word[HSL_ITEM_LAST_BIT] = last;
    return word;
  endfunction

  // CHAINING
  // An anchor as it lies in the anchor half, 16 B.
  function automatic logic [HSL_AN_W-1:0] anchor_word(int vertex, int r_end, longint q_end,
                                                      int span);
    logic [HSL_AN_W-1:0] word = '0;
    word[HSL_AN_VERTEX_LSB+:16] = 16'(vertex);
    word[HSL_AN_R_END_LSB+:HSL_AN_R_END_W] = HSL_AN_R_END_W'(r_end);
    word[HSL_AN_Q_END_LSB+:32] = 32'(q_end);
    word[HSL_AN_SPAN_LSB+:8] = 8'(span);
    return word;
  endfunction

  // A predecessor as a PE loads it, or an anchor as a row takes it. The low bit is the valid
  // bit of a loaded predecessor and the graph chaining flag of an anchor.
  function automatic logic [HSL_PE_ANCHOR_W-1:0] pe_anchor(int vertex, int r_end, longint q_end,
                                                           bit flag);
    logic [HSL_PE_ANCHOR_W-1:0] word = '0;
    word[HSL_PE_ANCHOR_GC_BIT] = flag;
    word[HSL_PE_ANCHOR_PRED_LSB+HSL_PE_PRED_VERTEX_LSB+:16] = 16'(vertex);
    word[HSL_PE_ANCHOR_PRED_LSB+HSL_PE_PRED_R_END_LSB+:16] = 16'(r_end);
    word[HSL_PE_ANCHOR_PRED_LSB+HSL_PE_PRED_Q_END_LSB+:32] = 32'(q_end);
    return word;
  endfunction
endpackage

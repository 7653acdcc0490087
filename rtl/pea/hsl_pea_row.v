// PE row: folded dual gap-affine and edit-distance wavefront of one item.
module hsl_pea_row #(
    parameter integer ROW_INDEX = 0
) (
    clk,
    rst_n,
    cmd_job_ctx,
    item_valid,
    item_ready,
    item,
    sbuf_we,
    sbuf_path,
    sbuf_slot,
    sbuf_addr,
    sbuf_data,
    busy,
    spad_req,
    spad_we,
    spad_en,
    spad_addr,
    spad_wdata,
    spad_gnt,
    spad_rvalid,
    spad_rdata,
    alloc_valid,
    alloc_first,
    alloc_words,
    alloc_ready,
    alloc_overflow,
    alloc_base,
    ed_valid,
    ed_ready,
    ed,
    end_valid,
    end_ready,
    end_data,
    allow_item,
    pe_own,
    pe_src_load,
    pe_src,
    pe_q_len,
    pe_p_len,
    pe_compute,
    pe_extend,
    pe_fix,
    pe_fix_offset,
    pe_finish,
    pe_chain_busy,
    pe_lane_m,
    pe_lane_query,
    pe_wbuf
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_spad_word.vh"
  `include "hsl_pea_bank.vh"
  `include "hsl_pea_row.vh"

  input wire clk;
  input wire rst_n;

  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;

  // ITEM AND SEQUENCE BUFFER
  input wire item_valid;
  output wire item_ready;
  input wire [HSL_ITEM_W-1:0] item;
  input wire sbuf_we;
  input wire sbuf_path;
  input wire sbuf_slot;
  input wire [HSL_SBUF_ADDR_W-1:0] sbuf_addr;
  input wire [HSL_DATA_W-1:0] sbuf_data;
  output wire busy;

  // SCRATCHPAD
  output wire spad_req;
  output wire spad_we;
  output wire [HSL_SPAD_REGIONS-1:0] spad_en;
  output wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_ADDR_W-1:0] spad_addr;
  output wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W-1:0] spad_wdata;
  input wire spad_gnt;
  // Read data lands by the round's own timing. The row checker compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire spad_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */
  // Offsets fill the low 192 bits of a word.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W-1:0] spad_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire alloc_valid;
  output wire alloc_first;
  output wire [HSL_SPAD_ALLOC_W-1:0] alloc_words;
  input wire alloc_ready;
  input wire alloc_overflow;
  input wire [HSL_SPAD_WORD_ADDR_W-1:0] alloc_base;

  // RESULTS
  output wire ed_valid;
  input wire ed_ready;
  output wire [HSL_EDR_W-1:0] ed;
  output wire end_valid;
  input wire end_ready;
  output wire [HSL_AEND_W-1:0] end_data;
  input wire allow_item;  // the array is not held by the chaining control

  // PE BANKS
  output wire pe_own;
  output wire pe_src_load;
  output wire [HSL_PE_SRC_W*HSL_PE_PER_ROW-1:0] pe_src;
  output wire [HSL_ITEM_ROW_LEN_W-1:0] pe_q_len;
  output wire [HSL_ITEM_ROW_LEN_W-1:0] pe_p_len;
  output wire pe_compute;
  output wire pe_extend;
  output wire [HSL_PE_PER_ROW-1:0] pe_fix;
  output wire [HSL_OFFSET_W*HSL_PE_PER_ROW-1:0] pe_fix_offset;
  output wire pe_finish;
  input wire pe_chain_busy;
  input wire [HSL_OFFSET_W*HSL_PE_PER_ROW-1:0] pe_lane_m;
  input wire [HSL_PE_POS_W*HSL_PE_PER_ROW-1:0] pe_lane_query;
  input wire [HSL_PE_WBUF_W*HSL_PE_PER_ROW-1:0] pe_wbuf;

  localparam integer LEN_W = HSL_ITEM_ROW_LEN_W;
  localparam integer FULL_W = HSL_ITEM_LEN_W;
  localparam integer SCORE_W = HSL_ROW_SCORE_W;
  localparam integer QR_W = HSL_ROW_QR_W;
  localparam integer SOURCES = HSL_ROW_SOURCES;
  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer RG = HSL_SPAD_REGIONS;
  localparam integer PASS_W = HSL_ROW_PASS_W;
  localparam integer WORDS_W = HSL_ROW_WORDS_W;
  localparam integer DQ_W = HSL_ROW_DQ_W;
  localparam integer DR_W = HSL_ROW_DR_W;
  localparam integer DELTA_W = HSL_ROW_DELTA_W;
  localparam integer HALF_RING = HSL_SPAD_REGION_WORDS / 2;
  localparam integer JOB_CTX_ALL_W = (1 << HSL_SLOT_W) * HSL_JCTX_W;  // padded to every slot code
  localparam [FULL_W-1:0] MAX_BASES = HSL_ITEM_MAX_BASES[FULL_W-1:0];
  localparam [WORDS_W:0] RING_WORDS = HSL_SPAD_REGION_WORDS[WORDS_W:0];
  localparam [RG-1:0] ALIGN_REGIONS = {RG{1'b1}};
  localparam [RG-1:0] EDIT_REGIONS = (1 << HSL_SPAD_REGION_M) | (1 << HSL_SPAD_REGION_I1) |
      (1 << HSL_SPAD_REGION_D1);

  // ITEM
  reg  [   HSL_ROW_STATE_W-1:0] state_q;
  reg  [                  15:0] item_id_q;
  reg                           item_edit_q;
  reg  [             LEN_W-1:0] q_len_q;
  reg  [             LEN_W-1:0] p_len_q;
  reg  [            FULL_W-1:0] end_q_len_q;  // whole lengths, for the end only
  reg  [            FULL_W-1:0] end_p_len_q;
  reg  [                  11:0] item_pair_q;
  reg  [                   4:0] item_rank_q;
  reg                           item_last_q;
  reg                           buf_slot_q;
  reg  [           SCORE_W-1:0] score_q;
  reg                           overflow_q;
  reg                           first_alloc_q;

  // TRAILER
  reg  [                AW-1:0] first_base_q;
  reg  [HSL_STRAIL_WORDS_W-1:0] item_words_q;
  reg  [ HSL_STRAIL_PASS_W-1:0] end_pass_q;
  reg  [ HSL_STRAIL_LANE_W-1:0] end_lane_q;
  wire                          trail_needed;

  wire                          item_take;
  // Only the penalty fields of the job context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     JOB_CTX_ALL_W-1:0] job_ctx_all;
  wire [        HSL_JCTX_W-1:0] item_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        HSL_SLOT_W-1:0] item_slot;
  wire [            FULL_W-1:0] item_q_len;
  wire [            FULL_W-1:0] item_p_len;
  wire [             LEN_W-1:0] item_q_row;
  wire [             LEN_W-1:0] item_p_row;
  wire                          item_too_long;

  assign item_take = item_valid && item_ready;
  assign item_slot = item[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W];
  // Slot codes past the last job read zeros, so the select stays inside the vector.
  assign job_ctx_all = {{((1 << HSL_SLOT_W) - HSL_NUM_SLOTS) * HSL_JCTX_W{1'b0}}, cmd_job_ctx};
  assign item_ctx = job_ctx_all[item_slot*HSL_JCTX_W+:HSL_JCTX_W];
  assign item_q_len = item[HSL_ITEM_Q_LEN_LSB+:FULL_W];
  assign item_p_len = item[HSL_ITEM_P_LEN_LSB+:FULL_W];
  assign item_too_long = (item_q_len > MAX_BASES) || (item_p_len > MAX_BASES);

  // The row keeps the low 12 bits of each length for its lanes, with no logic
  // in front of q_len_q. An item with a longer side ends at intake, so only
  // its end record needs the whole length.
  assign item_q_row = item_q_len[LEN_W-1:0];
  assign item_p_row = item_p_len[LEN_W-1:0];

  // DIRECTORY
  wire                             look_done;
  wire                             gap2_on;
  wire [HSL_ROW_DIR_W*SOURCES-1:0] entries;
  wire [              SOURCES-1:0] cached;
  wire [      DELTA_W*SOURCES-1:0] deltas;
  wire                             dir_wr_en;
  wire [        HSL_ROW_DIR_W-1:0] dir_wr_data;

  hsl_pea_row_dir u_dir (
      .clk       (clk),
      .rst_n     (rst_n),
      .item_take (item_take),
      .item_edit (item[HSL_ITEM_EDIT_BIT]),
      .penalty_x (item_ctx[HSL_JD_X_LSB+:HSL_PEN_W]),
      .penalty_o1(item_ctx[HSL_JD_O1_LSB+:HSL_PEN_W]),
      .penalty_e1(item_ctx[HSL_JD_E1_LSB+:HSL_PEN_W]),
      .penalty_o2(item_ctx[HSL_JD_O2_LSB+:HSL_PEN_W]),
      .penalty_e2(item_ctx[HSL_JD_E2_LSB+:HSL_PEN_W]),
      .score     (score_q),
      .look      (state_q == HSL_ROW_ST_LOOK),
      .look_done (look_done),
      .wr_en     (dir_wr_en),
      .wr_data   (dir_wr_data),
      .gap2_on   (gap2_on),
      .entries   (entries),
      .cached    (cached),
      .deltas    (deltas)
  );

  // CURRENT SCORE
  reg  [           QR_W-1:0] cur_h_q;
  reg  [           QR_W-1:0] cur_hid1_q;
  reg  [           QR_W-1:0] cur_hid2_q;
  reg                        cur_g1_q;
  reg                        cur_g2_q;
  reg  [        WORDS_W-1:0] cur_words_q;
  reg  [        WORDS_W-1:0] prev_words_q;
  reg  [             AW-1:0] cur_base_q;
  reg  [        SOURCES-1:0] src_on_q;

  // EXTENTS OF THE NEW SCORE
  wire [        SOURCES-1:0] src_match;
  wire [        SOURCES-1:0] new_src_on;
  wire                       new_g1;
  wire                       new_g2;
  wire [           QR_W-1:0] new_hid1;
  wire [           QR_W-1:0] new_hid2;
  wire                       new_m;
  wire [           QR_W-1:0] new_h;
  wire [        WORDS_W-1:0] new_words;
  wire [   DQ_W*SOURCES-1:0] align_dq_bus;
  wire [   DR_W*SOURCES-1:0] align_dr_bus;
  wire [WORDS_W*SOURCES-1:0] start_words_bus;
  wire [           QR_W-1:0] cur_h_value;

  hsl_pea_row_extent u_extent (
      .entries    (entries),
      .cached     (cached),
      .deltas     (deltas),
      .score      (score_q),
      .gap2_on    (gap2_on),
      .cur_h      (cur_h_q),
      .src_match  (src_match),
      .src_on     (new_src_on),
      .new_g1     (new_g1),
      .new_g2     (new_g2),
      .new_hid1   (new_hid1),
      .new_hid2   (new_hid2),
      .new_m      (new_m),
      .new_h      (new_h),
      .new_words  (new_words),
      .align_dq   (align_dq_bus),
      .align_dr   (align_dr_bus),
      .start_words(start_words_bus),
      .cur_h_value(cur_h_value)
  );

  // ALLOCATION
  wire          ed_over;
  wire          alloc_done;
  wire          alloc_bad;
  wire [AW-1:0] score_base;
  wire          score_stop;

  assign ed_over = ({1'b0, cur_words_q} + {1'b0, prev_words_q}) > RING_WORDS;
  assign alloc_done = (state_q == HSL_ROW_ST_ALLOC) && (item_edit_q || alloc_ready);
  assign alloc_bad = item_edit_q ? ed_over : alloc_overflow;
  assign score_base = item_edit_q ? (score_q[0] ? HALF_RING[AW-1:0] : {AW{1'b0}}) : alloc_base;
  assign score_stop = (state_q == HSL_ROW_ST_EXTENT) && !new_m && (score_q == {SCORE_W{1'b1}});

  assign dir_wr_en = alloc_done && !alloc_bad;
  assign dir_wr_data = {score_base, cur_hid2_q, cur_g2_q, cur_hid1_q, cur_g1_q, cur_h_q, score_q};

  // PASS PIPELINE
  // A pass moves from the windows to the source bank, is computed into the
  // lane bank, extends there and moves to the write bank. Each bank holds
  // one pass, so every step waits for the bank ahead of it.
  reg               pe_own_q;
  reg               own_settled_q;
  reg               src_full_q;
  reg               ext_busy_q;
  reg               wpend_q;
  reg  [PASS_W-1:0] src_pass_q;
  reg  [PASS_W-1:0] lane_pass_q;
  reg  [PASS_W-1:0] wpass_q;

  wire              in_pass;
  wire              window_ready;
  wire [PASS_W-1:0] fetch_pass;
  wire              src_load;
  wire              compute;
  wire              finish;
  wire              ext_done;
  wire              write_grant;
  wire              end_hit;
  wire              item_stop;
  wire              score_done;
  wire              write_next;
  wire [    AW-1:0] write_pass;
  wire              trail_go;

  assign in_pass = (state_q == HSL_ROW_ST_PASS);
  assign src_load = in_pass && window_ready && !src_full_q && own_settled_q;
  assign finish = in_pass && ext_busy_q && ext_done && !wpend_q;
  assign compute = in_pass && src_full_q && (!ext_busy_q || finish);
  assign write_grant = in_pass && spad_req && spad_we && spad_gnt;
  assign item_stop = write_grant && end_hit;
  assign score_done = write_grant && !end_hit && (wpass_q + 1'b1 == cur_words_q);
  assign write_next = finish || (wpend_q && !write_grant);
  assign write_pass = finish ? lane_pass_q[AW-1:0] : wpass_q[AW-1:0];

  // An alignment item that holds words leaves a trailer for traceback.
  assign trail_needed = !item_edit_q && (item_words_q != {HSL_STRAIL_WORDS_W{1'b0}});
  assign trail_go = (trail_needed && (score_stop || (alloc_done && alloc_bad))) ||
      (item_stop && !item_edit_q);

  // BANK ROUNDS
  wire [               SOURCES-1:0] src_enable;
  wire [            AW*SOURCES-1:0] src_base_bus;
  wire [HSL_SLINK_DQ_W*SOURCES-1:0] link_dq;
  wire [          DR_W*SOURCES-1:0] link_dr;
  wire [       WORDS_W*SOURCES-1:0] link_words;
  wire [            AW*SOURCES-1:0] link_base;
  wire [      HSL_ROW_ACCESSES-1:0] land;
  wire [      HSL_ROW_ACCESSES-1:0] land_read;
  // Read by the row checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                              prologue;
  wire [        HSL_ROW_SLOT_W-1:0] fetch_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      assign src_base_bus[source*AW+:AW] = entries[source*HSL_ROW_DIR_W+HSL_ROW_DIR_BASE_LSB+:AW];
    end
  endgenerate

  assign src_enable = src_on_q;

  hsl_pea_row_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (state_q == HSL_ROW_ST_ALLOC),
      .src_match    (src_match),
      .src_enable   (src_enable),
      .align_dq     (align_dq_bus),
      .align_dr     (align_dr_bus),
      .src_words    (start_words_bus),
      .src_base     (src_base_bus),
      .start        (dir_wr_en),
      .halt         (item_stop),
      .cur_words    (cur_words_q),
      .src_load     (src_load),
      .write_next   (write_next),
      .write_regions(item_edit_q ? EDIT_REGIONS : ALIGN_REGIONS),
      .write_addr   (cur_base_q + write_pass),
      .trail_go     (trail_go),
      .trail_addr   (first_base_q),
      .spad_gnt     (spad_gnt),
      .spad_req     (spad_req),
      .spad_we      (spad_we),
      .spad_en      (spad_en),
      .spad_addr    (spad_addr),
      .land         (land),
      .land_read    (land_read),
      .window_ready (window_ready),
      .fetch_pass   (fetch_pass),
      .prologue     (prologue),
      .slot         (fetch_slot),
      .link_dq      (link_dq),
      .link_dr      (link_dr),
      .link_words   (link_words),
      .link_base    (link_base)
  );

  // WINDOWS AND PICKS
  hsl_pea_row_pick u_pick (
      .clk       (clk),
      .rd_data   (spad_rdata),
      .land      (land),
      .land_read (land_read),
      .src_shift (link_dr),
      .fetch_pass(fetch_pass),
      .cur_h     (cur_h_value),
      .score_zero(score_q == {SCORE_W{1'b0}}),
      .pe_src    (pe_src)
  );

  // SOURCE LINKS
  // Traceback follows these from a word to the words of its source scores.
  wire [HSL_SLINK_W*SOURCES-1:0] links;

  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_link
      assign links[source*HSL_SLINK_W+:HSL_SLINK_W] = {
        link_dr[source*DR_W+:DR_W],
        link_dq[source*HSL_SLINK_DQ_W+:HSL_SLINK_DQ_W],
        link_words[source*WORDS_W+:WORDS_W],
        link_base[source*AW+:AW],
        src_enable[source]
      };
    end
  endgenerate

  // WRITE WORDS AND END CELL
  wire [HSL_STRAIL_LANE_W-1:0] end_lane;

  hsl_pea_row_word u_word (
      .wbuf      (pe_wbuf),
      .q_len     (q_len_q),
      .p_len     (p_len_q),
      .links     (links),
      .origin    (score_q == {SCORE_W{1'b0}}),
      .gap1      (cur_g1_q),
      .gap2      (cur_g2_q),
      .trail     (state_q == HSL_ROW_ST_TRAIL),
      .end_base  (cur_base_q),
      .end_pass  (end_pass_q),
      .end_lane_q(end_lane_q),
      .item_words(item_words_q),
      .words     (spad_wdata),
      .end_hit   (end_hit),
      .end_lane  (end_lane)
  );

  // EXTENSION
  hsl_pea_row_ext u_ext (
      .clk       (clk),
      .rst_n     (rst_n),
      .sbuf_we   (sbuf_we),
      .sbuf_path (sbuf_path),
      .sbuf_slot (sbuf_slot),
      .sbuf_addr (sbuf_addr),
      .sbuf_data (sbuf_data),
      .read_slot (buf_slot_q),
      .take      (item_take),
      .q_len     (q_len_q),
      .p_len     (p_len_q),
      .start     (compute),
      .extending (ext_busy_q),
      .lane_m    (pe_lane_m),
      .lane_query(pe_lane_query),
      .done      (ext_done),
      .fix       (pe_fix),
      .fix_offset(pe_fix_offset)
  );

  // PE BANKS
  assign pe_own = pe_own_q;
  assign pe_src_load = src_load;
  assign pe_q_len = q_len_q;
  assign pe_p_len = p_len_q;
  assign pe_compute = compute;
  assign pe_extend = ext_busy_q;
  assign pe_finish = finish;

  // PASS REGISTERS
  // The row takes its PEs once no chaining operation is left in them. Each
  // PE follows the owner a cycle later, so the first load waits one more.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_own_q      <= 1'b0;
      own_settled_q <= 1'b0;
      src_full_q    <= 1'b0;
      ext_busy_q    <= 1'b0;
      wpend_q       <= 1'b0;
      src_pass_q    <= {PASS_W{1'b0}};
      lane_pass_q   <= {PASS_W{1'b0}};
      wpass_q       <= {PASS_W{1'b0}};
    end else begin
      if (state_q == HSL_ROW_ST_IDLE) begin
        pe_own_q <= 1'b0;
      end else if (!pe_chain_busy) begin
        pe_own_q <= 1'b1;
      end
      own_settled_q <= pe_own_q && (state_q != HSL_ROW_ST_IDLE);

      if (item_stop) begin
        src_full_q <= 1'b0;
        ext_busy_q <= 1'b0;
        wpend_q    <= 1'b0;
      end else begin
        if (src_load) begin
          src_full_q <= 1'b1;
          src_pass_q <= fetch_pass;
        end else if (compute) begin
          src_full_q <= 1'b0;
        end

        if (compute) begin
          ext_busy_q  <= 1'b1;
          lane_pass_q <= src_pass_q;
        end else if (finish) begin
          ext_busy_q <= 1'b0;
        end

        if (finish) begin
          wpend_q <= 1'b1;
          wpass_q <= lane_pass_q;
        end else if (write_grant) begin
          wpend_q <= 1'b0;
        end
      end
    end
  end

  // ITEM CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= HSL_ROW_ST_IDLE;
      item_id_q     <= 16'd0;
      item_edit_q   <= 1'b0;
      q_len_q       <= {LEN_W{1'b0}};
      p_len_q       <= {LEN_W{1'b0}};
      end_q_len_q   <= {FULL_W{1'b0}};
      end_p_len_q   <= {FULL_W{1'b0}};
      item_pair_q   <= 12'd0;
      item_rank_q   <= 5'd0;
      item_last_q   <= 1'b0;
      buf_slot_q    <= 1'b0;
      score_q       <= {SCORE_W{1'b0}};
      overflow_q    <= 1'b0;
      first_alloc_q <= 1'b0;
      first_base_q  <= {AW{1'b0}};
      item_words_q  <= {HSL_STRAIL_WORDS_W{1'b0}};
      end_pass_q    <= {HSL_STRAIL_PASS_W{1'b0}};
      end_lane_q    <= {HSL_STRAIL_LANE_W{1'b0}};
      cur_h_q       <= {QR_W{1'b0}};
      cur_hid1_q    <= {QR_W{1'b0}};
      cur_hid2_q    <= {QR_W{1'b0}};
      cur_g1_q      <= 1'b0;
      cur_g2_q      <= 1'b0;
      cur_words_q   <= {WORDS_W{1'b0}};
      prev_words_q  <= {WORDS_W{1'b0}};
      cur_base_q    <= {AW{1'b0}};
      src_on_q      <= {SOURCES{1'b0}};
    end else begin
      case (state_q)

        // ITEM START
        HSL_ROW_ST_IDLE: begin
          if (item_take) begin
            item_id_q     <= item[HSL_ITEM_ID_LSB+:HSL_ITEM_ID_W];
            item_edit_q   <= item[HSL_ITEM_EDIT_BIT];
            q_len_q       <= item_q_row;
            p_len_q       <= item_p_row;
            end_q_len_q   <= item_q_len;
            end_p_len_q   <= item_p_len;
            item_pair_q   <= item[HSL_ITEM_PAIR_LSB+:HSL_ITEM_PAIR_W];
            item_rank_q   <= item[HSL_ITEM_RANK_LSB+:HSL_ITEM_RANK_W];
            item_last_q   <= item[HSL_ITEM_LAST_BIT];
            score_q       <= {SCORE_W{1'b0}};
            overflow_q    <= item_too_long;
            first_alloc_q <= 1'b1;
            item_words_q  <= {HSL_STRAIL_WORDS_W{1'b0}};
            prev_words_q  <= {WORDS_W{1'b0}};
            state_q       <= item_too_long ? HSL_ROW_ST_END : HSL_ROW_ST_LOOK;
          end
        end

        // LOOKBACK
        HSL_ROW_ST_LOOK: begin
          if (look_done) begin
            state_q <= HSL_ROW_ST_EXTENT;
          end
        end

        // EXTENTS
        HSL_ROW_ST_EXTENT: begin
          if (score_stop) begin
            overflow_q <= 1'b1;
            state_q    <= trail_needed ? HSL_ROW_ST_TRAIL : HSL_ROW_ST_END;
          end else if (!new_m) begin
            score_q <= score_q + 1'b1;
            state_q <= HSL_ROW_ST_LOOK;
          end else begin
            cur_h_q     <= new_h;
            cur_hid1_q  <= new_hid1;
            cur_hid2_q  <= new_hid2;
            cur_g1_q    <= new_g1;
            cur_g2_q    <= new_g2;
            cur_words_q <= new_words;
            src_on_q    <= new_src_on;
            state_q     <= HSL_ROW_ST_ALLOC;
          end
        end

        // WORDS OF THE SCORE
        HSL_ROW_ST_ALLOC: begin
          if (alloc_done) begin
            first_alloc_q <= 1'b0;
            if (alloc_bad) begin
              overflow_q <= 1'b1;
              state_q    <= trail_needed ? HSL_ROW_ST_TRAIL : HSL_ROW_ST_END;
            end else begin
              if (first_alloc_q) begin
                first_base_q <= score_base;
              end
              if (!item_edit_q) begin
                item_words_q <= item_words_q + cur_words_q;
              end
              prev_words_q <= cur_words_q;
              cur_base_q   <= score_base;
              state_q      <= HSL_ROW_ST_PASS;
            end
          end
        end

        // PASSES OF THE SCORE
        // The write of the pass with the end cell ends the item and drops
        // the passes behind it. The write of the last pass ends the score.
        HSL_ROW_ST_PASS: begin
          if (item_stop) begin
            end_pass_q <= wpass_q;
            end_lane_q <= end_lane;
            state_q    <= item_edit_q ? HSL_ROW_ST_END : HSL_ROW_ST_TRAIL;
          end else if (score_done) begin
            score_q <= score_q + 1'b1;
            state_q <= HSL_ROW_ST_LOOK;
          end
        end

        // ITEM TRAILER
        HSL_ROW_ST_TRAIL: begin
          if (spad_req && spad_gnt) begin
            state_q <= HSL_ROW_ST_END;
          end
        end

        // ITEM END
        HSL_ROW_ST_END: begin
          if ((item_edit_q && ed_ready) || (!item_edit_q && end_ready)) begin
            buf_slot_q <= !buf_slot_q;
            state_q    <= HSL_ROW_ST_IDLE;
          end
        end

        default: state_q <= HSL_ROW_ST_IDLE;
      endcase
    end
  end

  // ALLOCATION PORT
  assign alloc_valid = (state_q == HSL_ROW_ST_ALLOC) && !item_edit_q;
  assign alloc_first = first_alloc_q;
  assign alloc_words = cur_words_q;

  // OUTPUTS
  assign item_ready = (state_q == HSL_ROW_ST_IDLE) && allow_item;
  assign busy = (state_q != HSL_ROW_ST_IDLE);

  assign ed_valid = (state_q == HSL_ROW_ST_END) && item_edit_q;
  assign ed[HSL_EDR_ID_LSB+:16] = item_id_q;
  assign ed[HSL_EDR_PAIR_LSB+:12] = item_pair_q;
  assign ed[HSL_EDR_RANK_LSB+:5] = item_rank_q;
  assign ed[HSL_EDR_DIST_LSB+:16] = score_q;
  assign ed[HSL_EDR_OVERFLOW_BIT] = overflow_q;

  assign end_valid = (state_q == HSL_ROW_ST_END) && !item_edit_q;
  assign end_data[HSL_AEND_ID_LSB+:16] = item_id_q;
  assign end_data[HSL_AEND_ROW_LSB+:HSL_ROW_ID_W] = ROW_INDEX[HSL_ROW_ID_W-1:0];
  assign end_data[HSL_AEND_SCORE_LSB+:16] = score_q;
  assign end_data[HSL_AEND_OVERFLOW_BIT] = overflow_q;
  assign end_data[HSL_AEND_Q_LEN_LSB+:FULL_W] = end_q_len_q;
  assign end_data[HSL_AEND_P_LEN_LSB+:FULL_W] = end_p_len_q;
  assign end_data[HSL_AEND_LAST_BIT] = item_last_q;

endmodule

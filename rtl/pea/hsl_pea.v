// PE array unit: the chaining control, the row controllers and the shared PE array.
module hsl_pea #(
    parameter integer ROWS = 16
) (
    clk,
    rst_n,
    cmd_job_ctx,
    seq_xcmd,
    seq_pea_cmd_valid,
    pea_seq_cmd_ready,
    pea_seq_done_valid,
    seq_pea_done_ready,
    pea_seq_done_op,
    seq_pea_mode,
    seq_pea_item_valid,
    pea_seq_item_ready,
    seq_pea_item,
    seq_pea_sbuf_we,
    seq_pea_sbuf_path,
    seq_pea_sbuf_slot,
    seq_pea_sbuf_addr,
    seq_pea_sbuf_data,
    pea_seq_row_busy,
    glb_req,
    glb_we,
    glb_addr,
    glb_wdata,
    glb_gnt,
    glb_rvalid,
    glb_rdata,
    pea_rmq_clear,
    pea_rmq_upd_valid,
    pea_rmq_upd_index,
    pea_rmq_upd_key,
    pea_rmq_qry_valid,
    pea_rmq_qry_index,
    pea_rmq_qry_first,
    rmq_pea_res_valid,
    rmq_pea_res_found,
    rmq_pea_res_key,
    pea_flt_anchor_valid,
    flt_pea_anchor_ready,
    pea_flt_anchor,
    pea_flt_chain_valid,
    flt_pea_chain_ready,
    pea_flt_chain,
    pea_flt_lc_last,
    flt_pea_gc_valid,
    pea_flt_gc_ready,
    flt_pea_gc,
    pea_flt_gcr_valid,
    flt_pea_gcr_ready,
    pea_flt_gcr,
    pea_flt_ed_valid,
    flt_pea_ed_ready,
    pea_flt_ed,
    pea_spad_req,
    pea_spad_we,
    pea_spad_en,
    pea_spad_addr,
    pea_spad_wdata,
    spad_pea_gnt,
    spad_pea_rvalid,
    spad_pea_rdata,
    pea_spad_alloc_valid,
    pea_spad_alloc_first,
    pea_spad_alloc_words,
    spad_pea_alloc_ready,
    spad_pea_overflow,
    spad_pea_alloc_base,
    pea_tbk_end_valid,
    tbk_pea_end_ready,
    pea_tbk_end,
    pea_prf_row_busy,
    pea_prf_lc_anchor,
    pea_prf_mode
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_bank.vh"

  input wire clk;
  input wire rst_n;

  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;

  // EXECUTE CONTROL
  input wire [HSL_XCMD_W-1:0] seq_xcmd;
  input wire seq_pea_cmd_valid;
  output wire pea_seq_cmd_ready;
  output wire pea_seq_done_valid;
  input wire seq_pea_done_ready;
  output wire [HSL_OP_W-1:0] pea_seq_done_op;
  input wire [HSL_MODE_W-1:0] seq_pea_mode;

  // ROW ITEMS AND SEQUENCE BUFFERS
  input wire [ROWS-1:0] seq_pea_item_valid;
  output wire [ROWS-1:0] pea_seq_item_ready;
  input wire [HSL_ITEM_W-1:0] seq_pea_item;
  input wire [ROWS-1:0] seq_pea_sbuf_we;
  input wire seq_pea_sbuf_path;
  input wire seq_pea_sbuf_slot;
  input wire [HSL_SBUF_ADDR_W-1:0] seq_pea_sbuf_addr;
  input wire [HSL_DATA_W-1:0] seq_pea_sbuf_data;
  output wire [ROWS-1:0] pea_seq_row_busy;

  // GLOBAL BUFFER PORT
  output wire glb_req;
  output wire glb_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  // RANGE QUERY
  output wire pea_rmq_clear;
  output wire pea_rmq_upd_valid;
  output wire [HSL_ANCHOR_IDX_W-1:0] pea_rmq_upd_index;
  output wire [HSL_RKEY_W-1:0] pea_rmq_upd_key;
  output wire pea_rmq_qry_valid;
  output wire [HSL_ANCHOR_IDX_W-1:0] pea_rmq_qry_index;
  output wire [HSL_ANCHOR_IDX_W-1:0] pea_rmq_qry_first;
  input wire rmq_pea_res_valid;
  input wire rmq_pea_res_found;
  input wire [HSL_RKEY_W-1:0] rmq_pea_res_key;

  // CHAINING STREAMS
  output wire pea_flt_anchor_valid;
  input wire flt_pea_anchor_ready;
  output wire [HSL_ARES_W-1:0] pea_flt_anchor;
  output wire pea_flt_chain_valid;
  input wire flt_pea_chain_ready;
  output wire [HSL_CHAIN_W-1:0] pea_flt_chain;
  output wire pea_flt_lc_last;
  input wire flt_pea_gc_valid;
  output wire pea_flt_gc_ready;
  input wire [HSL_GCI_W-1:0] flt_pea_gc;
  output wire pea_flt_gcr_valid;
  input wire flt_pea_gcr_ready;
  output wire [HSL_GCR_W-1:0] pea_flt_gcr;

  // EDIT-DISTANCE RESULTS
  output wire pea_flt_ed_valid;
  input wire flt_pea_ed_ready;
  output wire [HSL_EDR_W-1:0] pea_flt_ed;

  // SCRATCHPAD
  output wire [ROWS-1:0] pea_spad_req;
  output wire [ROWS-1:0] pea_spad_we;
  output wire [HSL_SPAD_REGIONS*ROWS-1:0] pea_spad_en;
  output wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_ADDR_W*ROWS-1:0] pea_spad_addr;
  output wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W*ROWS-1:0] pea_spad_wdata;
  input wire [ROWS-1:0] spad_pea_gnt;
  input wire [ROWS-1:0] spad_pea_rvalid;
  input wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W*ROWS-1:0] spad_pea_rdata;
  output wire [ROWS-1:0] pea_spad_alloc_valid;
  output wire [ROWS-1:0] pea_spad_alloc_first;
  output wire [HSL_SPAD_ALLOC_W*ROWS-1:0] pea_spad_alloc_words;
  input wire [ROWS-1:0] spad_pea_alloc_ready;
  input wire [ROWS-1:0] spad_pea_overflow;
  input wire [HSL_SPAD_WORD_ADDR_W*ROWS-1:0] spad_pea_alloc_base;

  // TRACEBACK
  output wire [ROWS-1:0] pea_tbk_end_valid;
  input wire [ROWS-1:0] tbk_pea_end_ready;
  output wire [HSL_AEND_W*ROWS-1:0] pea_tbk_end;

  // PERFORMANCE EVENTS
  output wire [ROWS-1:0] pea_prf_row_busy;
  output wire pea_prf_lc_anchor;
  output wire [HSL_MODE_W-1:0] pea_prf_mode;

  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer DW = HSL_SPAD_WORD_W;
  localparam integer RG = HSL_SPAD_REGIONS;
  localparam integer PES = HSL_PE_PER_ROW;
  localparam integer SLOTS = PES * ROWS;
  localparam integer OFF_W = HSL_OFFSET_W;
  localparam integer LEN_W = HSL_ITEM_ROW_LEN_W;
  localparam integer POS_W = HSL_PE_POS_W;
  localparam integer SRC_W = HSL_PE_SRC_W;
  localparam integer WBUF_W = HSL_PE_WBUF_W;
  localparam integer SCORE_W = HSL_PE_SCORE_W;
  localparam integer ANCHOR_W = HSL_PE_ANCHOR_W;

  // ARRAY OWNER
  // The chaining control holds the array from its command until two cycles
  // after its last operation has entered the PEs. It takes the array only
  // when every row is idle, and rows take no item while it holds it.
  wire [ROWS-1:0] row_busy;
  wire [ROWS-1:0] row_item_ready;
  wire            chain_cmd_ready;
  wire            chain_done_valid;
  wire            chain_pe_last;
  wire            cmd_gate;
  wire            cmd_fire;
  reg             owner_chain_q;
  reg  [     1:0] release_q;

  assign cmd_gate = (row_busy == {ROWS{1'b0}}) && ((seq_pea_item_valid & row_item_ready) == {ROWS{1'b0}});
  assign cmd_fire = seq_pea_cmd_valid && pea_seq_cmd_ready;
  assign pea_seq_cmd_ready = chain_cmd_ready && cmd_gate;
  assign pea_seq_done_valid = chain_done_valid;
  assign pea_seq_item_ready = row_item_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_chain_q <= 1'b0;
      release_q     <= 2'b00;
    end else begin
      release_q <= {release_q[0], chain_pe_last};
      if (cmd_fire) begin
        owner_chain_q <= 1'b1;
      end else if (release_q[1] || (chain_done_valid && seq_pea_done_ready)) begin
        owner_chain_q <= 1'b0;
      end
    end
  end

  // CHAINING CONTROL
  wire                               chain_upd_valid;
  wire [       HSL_ANCHOR_IDX_W-1:0] chain_upd_index;
  wire [             HSL_RKEY_W-1:0] chain_upd_key;
  wire [                   ROWS-1:0] chain_row_advance;
  wire [                   ROWS-1:0] chain_row_valid;
  wire [                   ROWS-1:0] chain_row_shift;
  wire [                   ROWS-1:0] chain_row_clear;
  wire [       HSL_GAMMA_W*ROWS-1:0] chain_row_gamma;
  wire [         HSL_GAP_W*ROWS-1:0] chain_row_max_gap;
  wire [          ANCHOR_W*ROWS-1:0] chain_row_anchor;
  wire [        HSL_SPAN_W*ROWS-1:0] chain_row_span;
  wire [       HSL_SCORE_W*ROWS-1:0] chain_row_base;
  wire [               ANCHOR_W-1:0] chain_entry_pred;
  wire [HSL_GCAND_W*HSL_KGC_MAX-1:0] chain_gc_cand;
  wire [                  SLOTS-1:0] array_chain_valid;
  wire [          SCORE_W*SLOTS-1:0] array_chain_score;
  wire [                   ROWS-1:0] array_chain_busy;

  hsl_pea_chain #(
      .ROWS(ROWS)
  ) u_chain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_job_ctx         (cmd_job_ctx),
      .seq_xcmd            (seq_xcmd),
      .seq_pea_cmd_valid   (seq_pea_cmd_valid && cmd_gate),
      .pea_seq_cmd_ready   (chain_cmd_ready),
      .pea_seq_done_valid  (chain_done_valid),
      .seq_pea_done_ready  (seq_pea_done_ready),
      .pea_seq_done_op     (pea_seq_done_op),
      .seq_pea_mode        (seq_pea_mode),
      .glb_req             (glb_req),
      .glb_we              (glb_we),
      .glb_addr            (glb_addr),
      .glb_wdata           (glb_wdata),
      .glb_gnt             (glb_gnt),
      .glb_rvalid          (glb_rvalid),
      .glb_rdata           (glb_rdata),
      .pea_rmq_clear       (pea_rmq_clear),
      .pea_rmq_upd_valid   (chain_upd_valid),
      .pea_rmq_upd_index   (chain_upd_index),
      .pea_rmq_upd_key     (chain_upd_key),
      .pea_rmq_qry_valid   (pea_rmq_qry_valid),
      .pea_rmq_qry_index   (pea_rmq_qry_index),
      .pea_rmq_qry_first   (pea_rmq_qry_first),
      .rmq_pea_res_valid   (rmq_pea_res_valid),
      .rmq_pea_res_found   (rmq_pea_res_found),
      .rmq_pea_res_key     (rmq_pea_res_key),
      .pea_flt_anchor_valid(pea_flt_anchor_valid),
      .flt_pea_anchor_ready(flt_pea_anchor_ready),
      .pea_flt_anchor      (pea_flt_anchor),
      .pea_flt_chain_valid (pea_flt_chain_valid),
      .flt_pea_chain_ready (flt_pea_chain_ready),
      .pea_flt_chain       (pea_flt_chain),
      .pea_flt_lc_last     (pea_flt_lc_last),
      .flt_pea_gc_valid    (flt_pea_gc_valid),
      .pea_flt_gc_ready    (pea_flt_gc_ready),
      .flt_pea_gc          (flt_pea_gc),
      .pea_flt_gcr_valid   (pea_flt_gcr_valid),
      .flt_pea_gcr_ready   (flt_pea_gcr_ready),
      .pea_flt_gcr         (pea_flt_gcr),
      .pea_prf_lc_anchor   (pea_prf_lc_anchor),
      .chain_row_advance   (chain_row_advance),
      .chain_row_valid     (chain_row_valid),
      .chain_row_shift     (chain_row_shift),
      .chain_row_clear     (chain_row_clear),
      .chain_row_gamma     (chain_row_gamma),
      .chain_row_max_gap   (chain_row_max_gap),
      .chain_row_anchor    (chain_row_anchor),
      .chain_row_span      (chain_row_span),
      .chain_row_base      (chain_row_base),
      .chain_entry_pred    (chain_entry_pred),
      .chain_gc_cand       (chain_gc_cand),
      .chain_pe_last       (chain_pe_last),
      .array_chain_valid   (array_chain_valid),
      .array_chain_score   (array_chain_score)
  );

  // RANGE TREE UPDATE
  // The update leaves the unit from registers, because its keys are formed
  // from the final score by a subtraction and a clamp. This adds one cycle
  // to the update latency, which the window margin of the chaining checker
  // includes. The key register loads in every cycle: with the enable of the
  // update, synthesis took it for the rescan store's write register and put
  // the subtraction back behind it.
  reg                        upd_valid_q;
  reg [HSL_ANCHOR_IDX_W-1:0] upd_index_q;
  reg [      HSL_RKEY_W-1:0] upd_key_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= chain_upd_valid;
    end
  end

  always @(posedge clk) begin
    upd_index_q <= chain_upd_index;
    upd_key_q   <= chain_upd_key;
  end

  assign pea_rmq_upd_valid = upd_valid_q;
  assign pea_rmq_upd_index = upd_index_q;
  assign pea_rmq_upd_key   = upd_key_q;

  // PE ARRAY
  wire [        ROWS-1:0] row_own;
  wire [        ROWS-1:0] row_src_load;
  wire [ SRC_W*SLOTS-1:0] row_src;
  wire [  LEN_W*ROWS-1:0] row_q_len;
  wire [  LEN_W*ROWS-1:0] row_p_len;
  wire [        ROWS-1:0] row_compute;
  wire [        ROWS-1:0] row_extend;
  wire [       SLOTS-1:0] row_fix;
  wire [ OFF_W*SLOTS-1:0] row_fix_offset;
  wire [        ROWS-1:0] row_finish;
  wire [ OFF_W*SLOTS-1:0] array_lane_m;
  wire [ POS_W*SLOTS-1:0] array_lane_query;
  wire [WBUF_W*SLOTS-1:0] array_wbuf;

  hsl_pea_array #(
      .ROWS(ROWS)
  ) u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .chain_row_advance(chain_row_advance),
      .chain_row_valid  (chain_row_valid),
      .chain_row_shift  (chain_row_shift),
      .chain_row_clear  (chain_row_clear),
      .chain_row_gamma  (chain_row_gamma),
      .chain_row_max_gap(chain_row_max_gap),
      .chain_row_anchor (chain_row_anchor),
      .chain_row_span   (chain_row_span),
      .chain_row_base   (chain_row_base),
      .chain_entry_pred (chain_entry_pred),
      .chain_gc_cand    (chain_gc_cand),
      .array_chain_valid(array_chain_valid),
      .array_chain_score(array_chain_score),
      .array_chain_busy (array_chain_busy),
      .row_own          (row_own),
      .row_src_load     (row_src_load),
      .row_src          (row_src),
      .row_q_len        (row_q_len),
      .row_p_len        (row_p_len),
      .row_compute      (row_compute),
      .row_extend       (row_extend),
      .row_fix          (row_fix),
      .row_fix_offset   (row_fix_offset),
      .row_finish       (row_finish),
      .array_lane_m     (array_lane_m),
      .array_lane_query (array_lane_query),
      .array_wbuf       (array_wbuf)
  );

  // ALIGNMENT ROWS
  wire [           ROWS-1:0] row_ed_valid;
  wire [           ROWS-1:0] row_ed_ready;
  wire [ HSL_EDR_W*ROWS-1:0] row_ed;
  wire [           ROWS-1:0] row_end_valid;
  wire [           ROWS-1:0] row_end_ready;
  wire [HSL_AEND_W*ROWS-1:0] row_end;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      hsl_pea_row #(
          .ROW_INDEX(row)
      ) u_row (
          .clk           (clk),
          .rst_n         (rst_n),
          .cmd_job_ctx   (cmd_job_ctx),
          .item_valid    (seq_pea_item_valid[row]),
          .item_ready    (row_item_ready[row]),
          .item          (seq_pea_item),
          .sbuf_we       (seq_pea_sbuf_we[row]),
          .sbuf_path     (seq_pea_sbuf_path),
          .sbuf_slot     (seq_pea_sbuf_slot),
          .sbuf_addr     (seq_pea_sbuf_addr),
          .sbuf_data     (seq_pea_sbuf_data),
          .busy          (row_busy[row]),
          .spad_req      (pea_spad_req[row]),
          .spad_we       (pea_spad_we[row]),
          .spad_en       (pea_spad_en[row*RG+:RG]),
          .spad_addr     (pea_spad_addr[row*RG*AW+:RG*AW]),
          .spad_wdata    (pea_spad_wdata[row*RG*DW+:RG*DW]),
          .spad_gnt      (spad_pea_gnt[row]),
          .spad_rvalid   (spad_pea_rvalid[row]),
          .spad_rdata    (spad_pea_rdata[row*RG*DW+:RG*DW]),
          .alloc_valid   (pea_spad_alloc_valid[row]),
          .alloc_first   (pea_spad_alloc_first[row]),
          .alloc_words   (pea_spad_alloc_words[row*8+:8]),
          .alloc_ready   (spad_pea_alloc_ready[row]),
          .alloc_overflow(spad_pea_overflow[row]),
          .alloc_base    (spad_pea_alloc_base[row*AW+:AW]),
          .ed_valid      (row_ed_valid[row]),
          .ed_ready      (row_ed_ready[row]),
          .ed            (row_ed[row*HSL_EDR_W+:HSL_EDR_W]),
          .end_valid     (row_end_valid[row]),
          .end_ready     (row_end_ready[row]),
          .end_data      (row_end[row*HSL_AEND_W+:HSL_AEND_W]),
          .allow_item    (!owner_chain_q),
          .pe_own        (row_own[row]),
          .pe_src_load   (row_src_load[row]),
          .pe_src        (row_src[row*PES*SRC_W+:PES*SRC_W]),
          .pe_q_len      (row_q_len[row*LEN_W+:LEN_W]),
          .pe_p_len      (row_p_len[row*LEN_W+:LEN_W]),
          .pe_compute    (row_compute[row]),
          .pe_extend     (row_extend[row]),
          .pe_fix        (row_fix[row*PES+:PES]),
          .pe_fix_offset (row_fix_offset[row*PES*OFF_W+:PES*OFF_W]),
          .pe_finish     (row_finish[row]),
          .pe_chain_busy (array_chain_busy[row]),
          .pe_lane_m     (array_lane_m[row*PES*OFF_W+:PES*OFF_W]),
          .pe_lane_query (array_lane_query[row*PES*POS_W+:PES*POS_W]),
          .pe_wbuf       (array_wbuf[row*PES*WBUF_W+:PES*WBUF_W])
      );
    end
  endgenerate

  // RESULT MERGE
  hsl_pea_merge #(
      .N    (ROWS),
      .WIDTH(HSL_EDR_W)
  ) u_ed_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_ed_valid),
      .in_ready (row_ed_ready),
      .in_data  (row_ed),
      .out_valid(pea_flt_ed_valid),
      .out_ready(flt_pea_ed_ready),
      .out_data (pea_flt_ed)
  );

  // Traceback takes each row's end on its own stream to keep item order.
  assign pea_tbk_end_valid = row_end_valid;
  assign row_end_ready     = tbk_pea_end_ready;
  assign pea_tbk_end       = row_end;

  // STATUS
  assign pea_seq_row_busy  = row_busy;
  assign pea_prf_row_busy  = row_busy;
  assign pea_prf_mode      = seq_pea_mode;

endmodule

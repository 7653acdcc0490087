// Chain filter, graph chaining control, bridge selection, mapping quality and record assembly.
module hsl_flt #(
    parameter integer ROWS = 16,
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
    cmd_job_ctx,
    seq_xcmd,
    seq_flt_cmd_valid,
    flt_seq_cmd_ready,
    flt_seq_done_valid,
    seq_flt_done_ready,
    flt_seq_done_op,
    flt_seq_item_valid,
    seq_flt_item_ready,
    flt_seq_item,
    flt_seq_tile_valid,
    seq_flt_tile_ready,
    flt_seq_tile,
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
    flt_gpf_chain_count,
    flt_gpf_chain_closed,
    flt_gpf_overflow,
    gpf_flt_pair_valid,
    flt_gpf_pair_ready,
    gpf_flt_pair,
    gpf_flt_overflow,
    tbk_flt_run_valid,
    flt_tbk_run_ready,
    tbk_flt_run,
    tbk_flt_pen_valid,
    flt_tbk_pen_ready,
    tbk_flt_pen,
    glb_req,
    glb_we,
    glb_addr,
    glb_wdata,
    glb_gnt,
    glb_rvalid,
    glb_rdata,
    glb_edit_req,
    glb_edit_addr,
    glb_edit_gnt,
    glb_edit_rvalid,
    glb_edit_rdata,
    glb_edit_own,
    flt_dma_wr_req_valid,
    dma_flt_wr_req_ready,
    flt_dma_wr_req,
    dma_flt_wr_done_valid,
    flt_dma_wr_done_ready,
    dma_wr_done
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;

  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;

  // OPERATIONS
  input wire [HSL_XCMD_W-1:0] seq_xcmd;
  input wire seq_flt_cmd_valid;
  output wire flt_seq_cmd_ready;
  output wire flt_seq_done_valid;
  input wire seq_flt_done_ready;
  output wire [HSL_OP_W-1:0] flt_seq_done_op;

  // ITEMS AND TILE RESULTS
  output wire flt_seq_item_valid;
  input wire seq_flt_item_ready;
  output wire [HSL_ITEM_W-1:0] flt_seq_item;
  output wire flt_seq_tile_valid;
  input wire seq_flt_tile_ready;
  output wire [HSL_TRES_W-1:0] flt_seq_tile;

  // PE ARRAY
  input wire pea_flt_anchor_valid;
  output wire flt_pea_anchor_ready;
  input wire [HSL_ARES_W-1:0] pea_flt_anchor;
  input wire pea_flt_chain_valid;
  output wire flt_pea_chain_ready;
  input wire [HSL_CHAIN_W-1:0] pea_flt_chain;
  input wire pea_flt_lc_last;
  output wire flt_pea_gc_valid;
  input wire pea_flt_gc_ready;
  output wire [HSL_GCI_W-1:0] flt_pea_gc;
  input wire pea_flt_gcr_valid;
  output wire flt_pea_gcr_ready;
  input wire [HSL_GCR_W-1:0] pea_flt_gcr;
  input wire pea_flt_ed_valid;
  output wire flt_pea_ed_ready;
  input wire [HSL_EDR_W-1:0] pea_flt_ed;

  // PATH FINDER
  output wire [HSL_CHAIN_CNT_W-1:0] flt_gpf_chain_count;
  output wire flt_gpf_chain_closed;
  output wire flt_gpf_overflow;
  input wire gpf_flt_pair_valid;
  output wire flt_gpf_pair_ready;
  input wire [HSL_PAIR_W-1:0] gpf_flt_pair;
  input wire gpf_flt_overflow;

  // TRACEBACK
  input wire tbk_flt_run_valid;
  output wire flt_tbk_run_ready;
  input wire [2*HSL_CRUN_W-1:0] tbk_flt_run;
  input wire tbk_flt_pen_valid;
  output wire flt_tbk_pen_ready;
  input wire [HSL_IPEN_W-1:0] tbk_flt_pen;

  // GLOBAL BUFFER PORT 6
  output wire glb_req;
  output wire glb_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  // GLOBAL BUFFER PORT 2 (edit-distance reads, shared with hsl_pea)
  output wire glb_edit_req;
  output wire [HSL_GLB_ADDR_W-1:0] glb_edit_addr;
  input wire glb_edit_gnt;
  input wire glb_edit_rvalid;
  input wire [HSL_DATA_W-1:0] glb_edit_rdata;
  output wire glb_edit_own;  // the word on the port is the reader's

  // DMA WRITE CLIENT 1
  output wire flt_dma_wr_req_valid;
  input wire dma_flt_wr_req_ready;
  output wire [HSL_DREQ_W-1:0] flt_dma_wr_req;
  input wire dma_flt_wr_done_valid;
  output wire flt_dma_wr_done_ready;
  input wire [HSL_DDONE_W-1:0] dma_wr_done;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer NP = HSL_FLT_PORTS;
  localparam integer SLOT_SPACE = 1 << HSL_SLOT_W;
  localparam integer SLOT_PAD = SLOT_SPACE - HSL_NUM_SLOTS;

  // COMMAND
  wire [             HSL_OP_W-1:0] cmd_op;
  wire [           HSL_TCTX_W-1:0] cmd_tctx;
  wire [           HSL_SLOT_W-1:0] cmd_slot;
  // only the tag, K_gc and minimum score are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           HSL_JCTX_W-1:0] cmd_job;
  /* verilator lint_on UNUSEDSIGNAL */
  // The slot indexes a copy padded to four entries, so the unused slot code
  // reads zero instead of past the end of the array.
  wire [SLOT_SPACE*HSL_JCTX_W-1:0] job_ctx_pad;
  wire                             cmd_wb;
  wire                             cmd_take;
  wire                             wb_idle;
  reg                              exec_busy_q;
  reg                              exec_done_q;
  reg  [             HSL_OP_W-1:0] exec_op_q;
  reg                              wb_done_q;
  reg                              release_q;
  reg                              release_answer_q;  // ALIGN is answered first, then RELEASE

  assign cmd_op = seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W];
  assign cmd_tctx = seq_xcmd[HSL_XCMD_TCTX_LSB+:HSL_TCTX_W];
  assign cmd_slot = cmd_tctx[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W];
  assign job_ctx_pad = {{(SLOT_PAD * HSL_JCTX_W) {1'b0}}, cmd_job_ctx};
  assign cmd_job = job_ctx_pad[cmd_slot*HSL_JCTX_W+:HSL_JCTX_W];
  assign cmd_wb = (cmd_op == HSL_OP_WRITEBACK);

  // Writeback has its own engine, so the next tile's chaining can start
  // while a record is still being written.
  // RELEASE is also taken while ALIGN runs, which ends the tile's alignment.
  assign flt_seq_cmd_ready = cmd_wb ? (wb_idle && !wb_done_q) :
      (cmd_op == HSL_OP_RELEASE) ? (!exec_done_q && !release_answer_q &&
                                    (!exec_busy_q || (exec_op_q == HSL_OP_ALIGN))) :
      (!exec_busy_q && !exec_done_q);
  assign cmd_take = seq_flt_cmd_valid && flt_seq_cmd_ready;

  wire take_lc;
  wire take_edit;
  wire take_gc;
  wire take_align;
  wire take_other;
  wire take_wb;
  wire take_release;

  assign take_lc = cmd_take && (cmd_op == HSL_OP_LC);
  assign take_edit = cmd_take && (cmd_op == HSL_OP_EDIT);
  assign take_gc = cmd_take && (cmd_op == HSL_OP_GC);
  assign take_align = cmd_take && (cmd_op == HSL_OP_ALIGN);
  assign take_wb = cmd_take && cmd_wb;
  assign take_release = cmd_take && (cmd_op == HSL_OP_RELEASE);
  assign take_other = cmd_take && !take_lc && !take_edit && !take_gc && !take_align && !take_wb &&
      !take_release;

  // TILE RELEASE
  // After RELEASE the alignment of the tile stops at the next item boundary,
  // and runs and penalties are dropped until the next ALIGN, because
  // traceback still sends those of items already on the rows.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else if (take_align) begin
      release_q <= 1'b0;
    end else if (take_release) begin
      release_q <= 1'b1;
    end
  end

  // TILE OF THE EXECUTE PHASE
  reg  [      HSL_TCTX_W-1:0] tctx_q;
  reg  [                31:0] min_score_q;
  reg  [       HSL_KGC_W-1:0] kgc_q;

  wire [              GA-1:0] ir_base;
  wire [              GA-1:0] ir_words;
  wire [HSL_ANCHOR_CNT_W-1:0] anchors;
  wire [              GA-1:0] link_words;
  wire [              GA-1:0] chain_base;
  wire [              GA-1:0] region_top;

  assign ir_base = tctx_q[HSL_TCTX_IR_BASE_LSB+:GA];
  assign ir_words = tctx_q[HSL_TCTX_IR_WORDS_LSB+:GA];
  assign anchors = tctx_q[HSL_TCTX_ANCHORS_LSB+:HSL_ANCHOR_CNT_W];
  assign link_words = {5'd0, anchors[12:2]} + {15'd0, (anchors[1:0] != 2'd0)};
  assign chain_base = ir_base + link_words;
  assign region_top = ir_base + {1'b0, ir_words[GA-1:1]};

  reg start_lc_q;
  reg start_edit_q;
  reg start_gc_q;
  reg start_align_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tctx_q        <= {HSL_TCTX_W{1'b0}};
      min_score_q   <= 32'd0;
      kgc_q         <= {HSL_KGC_W{1'b0}};
      start_lc_q    <= 1'b0;
      start_edit_q  <= 1'b0;
      start_gc_q    <= 1'b0;
      start_align_q <= 1'b0;
    end else begin
      start_lc_q    <= take_lc;
      start_edit_q  <= take_edit;
      start_gc_q    <= take_gc;
      start_align_q <= take_align;
      if (take_lc) begin
        tctx_q      <= cmd_tctx;
        min_score_q <= cmd_job[HSL_JD_MIN_SCORE_LSB+:HSL_JD_MIN_SCORE_W];
        kgc_q       <= cmd_job[HSL_JD_KGC_LSB+:HSL_KGC_W];
      end
    end
  end

  // BUFFER PORT SHARING
  wire [           NP-1:0] client_req;
  wire [           NP-1:0] client_we;
  wire [        NP*GA-1:0] client_addr;
  wire [NP*HSL_DATA_W-1:0] client_wdata;
  wire [           NP-1:0] client_gnt;
  wire [           NP-1:0] client_rvalid;

  hsl_flt_port #(
      .N(NP)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .client_req   (client_req),
      .client_we    (client_we),
      .client_addr  (client_addr),
      .client_wdata (client_wdata),
      .client_gnt   (client_gnt),
      .client_rvalid(client_rvalid),
      .glb_req      (glb_req),
      .glb_we       (glb_we),
      .glb_addr     (glb_addr),
      .glb_wdata    (glb_wdata),
      .glb_gnt      (glb_gnt),
      .glb_rvalid   (glb_rvalid)
  );

  // ANCHOR LINKS AND LISTS
  wire                        link_wr_en;
  wire [HSL_ANCHOR_IDX_W-1:0] link_wr_addr;
  wire [  HSL_FLT_LINK_W-1:0] link_wr_data;
  wire                        walk_push;
  wire [HSL_ANCHOR_IDX_W-1:0] walk_end;
  wire                        links_idle;
  wire                        chain_wr_en;
  wire [HSL_ANCHOR_IDX_W-1:0] chain_wr_addr;
  wire [HSL_ANCHOR_IDX_W-1:0] chain_wr_data;
  wire                        chain_rd_en;
  wire [HSL_ANCHOR_IDX_W-1:0] chain_rd_addr;
  wire [HSL_ANCHOR_IDX_W-1:0] chain_rd_data;
  wire                        list_rd_en;
  wire [HSL_ANCHOR_IDX_W-1:0] list_rd_addr;
  wire [HSL_ANCHOR_IDX_W-1:0] list_rd_data;
  wire                        link_rd_en;
  wire [HSL_ANCHOR_IDX_W-1:0] link_rd_addr;
  wire [  HSL_FLT_LINK_W-1:0] link_rd_data;

  hsl_flt_links u_links (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_lc_q),
      .link_wr_en   (link_wr_en),
      .link_wr_addr (link_wr_addr),
      .link_wr_data (link_wr_data),
      .chain_push   (walk_push),
      .chain_end    (walk_end),
      .idle         (links_idle),
      .chain_wr_en  (chain_wr_en),
      .chain_wr_addr(chain_wr_addr),
      .chain_wr_data(chain_wr_data),
      .chain_rd_en  (chain_rd_en),
      .chain_rd_addr(chain_rd_addr),
      .chain_rd_data(chain_rd_data),
      .list_rd_en   (list_rd_en),
      .list_rd_addr (list_rd_addr),
      .list_rd_data (list_rd_data),
      .link_rd_en   (link_rd_en),
      .link_rd_addr (link_rd_addr),
      .link_rd_data (link_rd_data)
  );

  // LINEAR CHAINING INTAKE
  wire                           lc_done;
  wire [                   12:0] chain_count;
  wire [                   15:0] pair_count;
  wire                           path_truncated;
  wire                           lc_overflow;
  wire                           order_error;
  wire                           pairs_written;
  wire [     HSL_FLT_PASSES-1:0] pair_passes;
  wire                           map_valid;
  wire [HSL_FLT_MAP_ENTRY_W-1:0] map_entry;

  hsl_flt_lc u_lc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (start_lc_q),
      .anchors             (anchors),
      .chain_base          (chain_base),
      .region_top          (region_top),
      .min_score           (min_score_q),
      .done                (lc_done),
      .chain_count         (chain_count),
      .pair_count          (pair_count),
      .path_truncated      (path_truncated),
      .overflow            (lc_overflow),
      .order_error         (order_error),
      .pairs_written       (pairs_written),
      .pair_passes         (pair_passes),
      .map_valid           (map_valid),
      .map_entry           (map_entry),
      .pea_flt_anchor_valid(pea_flt_anchor_valid),
      .flt_pea_anchor_ready(flt_pea_anchor_ready),
      .pea_flt_anchor      (pea_flt_anchor),
      .pea_flt_chain_valid (pea_flt_chain_valid),
      .flt_pea_chain_ready (flt_pea_chain_ready),
      .pea_flt_chain       (pea_flt_chain),
      .pea_flt_lc_last     (pea_flt_lc_last),
      .chains_written      (flt_gpf_chain_count),
      .chains_closed       (flt_gpf_chain_closed),
      .gpf_flt_pair_valid  (gpf_flt_pair_valid),
      .flt_gpf_pair_ready  (flt_gpf_pair_ready),
      .gpf_flt_pair        (gpf_flt_pair),
      .link_wr_en          (link_wr_en),
      .link_wr_addr        (link_wr_addr),
      .link_wr_data        (link_wr_data),
      .walk_push           (walk_push),
      .walk_end            (walk_end),
      .chain_req           (client_req[HSL_FLT_PORT_CHAIN]),
      .chain_addr          (client_addr[HSL_FLT_PORT_CHAIN*GA+:GA]),
      .chain_wdata         (client_wdata[HSL_FLT_PORT_CHAIN*HSL_DATA_W+:HSL_DATA_W]),
      .chain_gnt           (client_gnt[HSL_FLT_PORT_CHAIN]),
      .pair_req            (client_req[HSL_FLT_PORT_PAIR]),
      .pair_addr           (client_addr[HSL_FLT_PORT_PAIR*GA+:GA]),
      .pair_wdata          (client_wdata[HSL_FLT_PORT_PAIR*HSL_DATA_W+:HSL_DATA_W]),
      .pair_gnt            (client_gnt[HSL_FLT_PORT_PAIR])
  );

  // The anchor coordinates arrive with the anchor results, so the anchor
  // client stays idle.
  assign client_req[HSL_FLT_PORT_ANCHOR] = 1'b0;
  assign client_addr[HSL_FLT_PORT_ANCHOR*GA+:GA] = {GA{1'b0}};

  // IR OVERFLOW
  // A tile that overflowed its IR half runs its later steps on no chains and
  // no pairs, so they end at once and the record is header-only.
  reg         path_full_q;
  wire        tile_overflow;
  wire [12:0] step_chains;
  wire [15:0] step_pairs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_full_q <= 1'b0;
    end else if (start_lc_q) begin
      path_full_q <= 1'b0;
    end else if (gpf_flt_overflow) begin
      path_full_q <= 1'b1;
    end
  end

  assign tile_overflow = lc_overflow || path_full_q;
  assign flt_gpf_overflow = lc_overflow;
  assign step_chains = tile_overflow ? 13'd0 : chain_count;
  assign step_pairs = tile_overflow ? 16'd0 : pair_count;

  assign client_we[HSL_FLT_PORT_ANCHOR] = 1'b0;
  assign client_we[HSL_FLT_PORT_CHAIN] = 1'b1;
  assign client_we[HSL_FLT_PORT_PAIR] = 1'b1;
  assign client_wdata[HSL_FLT_PORT_ANCHOR*HSL_DATA_W+:HSL_DATA_W] = {HSL_DATA_W{1'b0}};

  // EDIT-DISTANCE ITEMS AND BRIDGES
  wire                  edit_done;
  wire                  edit_item_valid;
  wire [HSL_ITEM_W-1:0] edit_item;

  hsl_flt_edit #(
      .ROWS     (ROWS),
      .GLB_ROW_W(GLB_ROW_W)
  ) u_edit (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_start        (start_lc_q),
      .map_valid       (map_valid),
      .map_entry       (map_entry),
      .start           (start_edit_q),
      .pair_count      (step_pairs),
      .region_top      (region_top),
      .pairs_written   (pairs_written),
      .pair_passes     (tile_overflow ? {HSL_FLT_PASSES{1'b0}} : pair_passes),
      .slot            (tctx_q[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W]),
      .parity          (tctx_q[HSL_TCTX_PARITY_BIT]),
      .done            (edit_done),
      .item_valid      (edit_item_valid),
      .item_ready      (seq_flt_item_ready),
      .item            (edit_item),
      .pea_flt_ed_valid(pea_flt_ed_valid),
      .flt_pea_ed_ready(flt_pea_ed_ready),
      .pea_flt_ed      (pea_flt_ed),
      .read_req        (glb_edit_req),
      .read_addr       (glb_edit_addr),
      .read_gnt        (glb_edit_gnt),
      .read_rvalid     (glb_edit_rvalid),
      .read_rdata      (glb_edit_rdata),
      .read_own        (glb_edit_own),
      .pair_req        (client_req[HSL_FLT_PORT_EDIT_PAIR]),
      .pair_addr       (client_addr[HSL_FLT_PORT_EDIT_PAIR*GA+:GA]),
      .pair_gnt        (client_gnt[HSL_FLT_PORT_EDIT_PAIR]),
      .pair_rvalid     (client_rvalid[HSL_FLT_PORT_EDIT_PAIR]),
      .glb_rdata       (glb_rdata),
      .update_req      (client_req[HSL_FLT_PORT_EDIT_UPDATE]),
      .update_addr     (client_addr[HSL_FLT_PORT_EDIT_UPDATE*GA+:GA]),
      .update_wdata    (client_wdata[HSL_FLT_PORT_EDIT_UPDATE*HSL_DATA_W+:HSL_DATA_W]),
      .update_gnt      (client_gnt[HSL_FLT_PORT_EDIT_UPDATE])
  );

  // The reader's reads left port 6 for port 2.
  assign client_req[HSL_FLT_PORT_EMIT] = 1'b0;
  assign client_addr[HSL_FLT_PORT_EMIT*GA+:GA] = {GA{1'b0}};
  assign client_we[HSL_FLT_PORT_EMIT] = 1'b0;
  assign client_we[HSL_FLT_PORT_EDIT_UPDATE] = 1'b1;
  assign client_we[HSL_FLT_PORT_EDIT_PAIR] = 1'b0;
  assign client_wdata[HSL_FLT_PORT_EDIT_PAIR*HSL_DATA_W+:HSL_DATA_W] = {HSL_DATA_W{1'b0}};
  assign client_wdata[HSL_FLT_PORT_EMIT*HSL_DATA_W+:HSL_DATA_W] = {HSL_DATA_W{1'b0}};

  // GRAPH CHAINING
  wire                   gc_done;
  wire [HSL_SCORE_W-1:0] best_score;
  wire [           11:0] best_index;
  wire                   second_valid;
  wire [HSL_SCORE_W-1:0] second_best;

  hsl_flt_gc u_gc (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start_gc_q),
      .chain_count      (step_chains),
      .pair_count       (step_pairs),
      .chain_base       (chain_base),
      .region_top       (region_top),
      .kgc              (kgc_q),
      .done             (gc_done),
      .best_score       (best_score),
      .best_index       (best_index),
      .second_valid     (second_valid),
      .second_score     (second_best),
      .flt_pea_gc_valid (flt_pea_gc_valid),
      .pea_flt_gc_ready (pea_flt_gc_ready),
      .flt_pea_gc       (flt_pea_gc),
      .pea_flt_gcr_valid(pea_flt_gcr_valid),
      .flt_pea_gcr_ready(flt_pea_gcr_ready),
      .pea_flt_gcr      (pea_flt_gcr),
      .send_req         (client_req[HSL_FLT_PORT_GC_SEND]),
      .send_addr        (client_addr[HSL_FLT_PORT_GC_SEND*GA+:GA]),
      .send_gnt         (client_gnt[HSL_FLT_PORT_GC_SEND]),
      .send_rvalid      (client_rvalid[HSL_FLT_PORT_GC_SEND]),
      .result_req       (client_req[HSL_FLT_PORT_GC_RESULT]),
      .result_addr      (client_addr[HSL_FLT_PORT_GC_RESULT*GA+:GA]),
      .result_wdata     (client_wdata[HSL_FLT_PORT_GC_RESULT*HSL_DATA_W+:HSL_DATA_W]),
      .result_gnt       (client_gnt[HSL_FLT_PORT_GC_RESULT]),
      .glb_rdata        (glb_rdata)
  );

  assign client_we[HSL_FLT_PORT_GC_SEND] = 1'b0;
  assign client_we[HSL_FLT_PORT_GC_RESULT] = 1'b1;
  assign client_wdata[HSL_FLT_PORT_GC_SEND*HSL_DATA_W+:HSL_DATA_W] = {HSL_DATA_W{1'b0}};

  // ALIGNMENT ITEMS AND RECORD PATH
  wire                    align_done;
  wire                    unmapped;
  wire                    no_second;
  wire [ HSL_SCORE_W-1:0] second_score;
  wire [  HSL_MAPQ_W-1:0] mapq;
  wire [  HSL_QPOS_W-1:0] query_start;
  wire [  HSL_QPOS_W-1:0] query_end;
  wire [HSL_OFFSET_W-1:0] ref_start;
  wire [HSL_OFFSET_W-1:0] ref_end;
  wire [            31:0] path_count;
  wire [            15:0] best_chains;
  wire [            15:0] item_count;
  wire [          GA-1:0] area_base;
  wire                    path_overflow;
  wire                    runs_start;
  wire [          GA-1:0] runs_addr;
  wire [  HSL_DATA_W-1:0] runs_word;
  wire [             2:0] runs_fill;
  wire                    runs_done;
  wire [            15:0] penalty_count;
  wire                    align_item_valid;
  wire [  HSL_ITEM_W-1:0] align_item;

  hsl_flt_align u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_align_q),
      .chain_count  (step_chains),
      .best_score   (best_score),
      .best_index   (best_index),
      .second_valid (second_valid),
      .second_in    (second_best),
      .link_base    (ir_base),
      .chain_base   (chain_base),
      .region_top   (region_top),
      .topo_base    (tctx_q[HSL_TCTX_TOPO_BASE_LSB+:GA]),
      .slot         (tctx_q[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W]),
      .parity       (tctx_q[HSL_TCTX_PARITY_BIT]),
      .release_tile (release_q),
      .done         (align_done),
      .unmapped     (unmapped),
      .no_second    (no_second),
      .second_score (second_score),
      .mapq         (mapq),
      .query_start  (query_start),
      .query_end    (query_end),
      .ref_start    (ref_start),
      .ref_end      (ref_end),
      .path_count   (path_count),
      .best_chains  (best_chains),
      .item_count   (item_count),
      .area_base    (area_base),
      .path_overflow(path_overflow),
      .runs_start   (runs_start),
      .runs_addr    (runs_addr),
      .runs_word    (runs_word),
      .runs_fill    (runs_fill),
      .runs_done    (runs_done),
      .penalty_count(penalty_count),
      .item_valid   (align_item_valid),
      .item_ready   (seq_flt_item_ready),
      .item         (align_item),
      .links_idle   (links_idle),
      .chain_wr_en  (chain_wr_en),
      .chain_wr_addr(chain_wr_addr),
      .chain_wr_data(chain_wr_data),
      .chain_rd_en  (chain_rd_en),
      .chain_rd_addr(chain_rd_addr),
      .chain_rd_data(chain_rd_data),
      .list_rd_en   (list_rd_en),
      .list_rd_addr (list_rd_addr),
      .list_rd_data (list_rd_data),
      .link_rd_en   (link_rd_en),
      .link_rd_addr (link_rd_addr),
      .link_rd_data (link_rd_data),
      .vertex_req   (client_req[HSL_FLT_PORT_VERTEX]),
      .vertex_addr  (client_addr[HSL_FLT_PORT_VERTEX*GA+:GA]),
      .vertex_gnt   (client_gnt[HSL_FLT_PORT_VERTEX]),
      .vertex_rvalid(client_rvalid[HSL_FLT_PORT_VERTEX]),
      .glb_req      (client_req[HSL_FLT_PORT_ALIGN]),
      .glb_we       (client_we[HSL_FLT_PORT_ALIGN]),
      .glb_addr     (client_addr[HSL_FLT_PORT_ALIGN*GA+:GA]),
      .glb_wdata    (client_wdata[HSL_FLT_PORT_ALIGN*HSL_DATA_W+:HSL_DATA_W]),
      .glb_gnt      (client_gnt[HSL_FLT_PORT_ALIGN]),
      .glb_rvalid   (client_rvalid[HSL_FLT_PORT_ALIGN]),
      .glb_rdata    (glb_rdata)
  );

  assign client_we[HSL_FLT_PORT_VERTEX] = 1'b0;
  assign client_wdata[HSL_FLT_PORT_VERTEX*HSL_DATA_W+:HSL_DATA_W] = {HSL_DATA_W{1'b0}};

  assign flt_seq_item_valid = edit_item_valid || align_item_valid;
  assign flt_seq_item = align_item_valid ? align_item : edit_item;

  // CIGAR RUNS AND PENALTIES
  wire [          31:0] run_count;
  wire [          31:0] penalty;
  wire                  item_overflow;
  wire                  runs_overflow;

  // The trailing clip is subtracted a cycle ahead, off the collector's load
  // path. The aligned range is final several cycles before the runs start.
  reg  [HSL_QPOS_W-1:0] trail_clip_q;
  wire [HSL_QPOS_W-1:0] query_len;
  wire [HSL_QPOS_W-1:0] trail_clip;

  assign query_len = tctx_q[HSL_TCTX_QUERY_LEN_LSB+:HSL_QPOS_W];

  hsl_carry_select #(
      .WIDTH   (HSL_QPOS_W),
      .SUBTRACT(1)
  ) u_trail_clip (
      .a     (query_len),
      .b     (query_end),
      .result(trail_clip)
  );

  always @(posedge clk) begin
    trail_clip_q <= trail_clip;
  end

  hsl_flt_runs u_runs (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (start_align_q),
      .discard          (release_q),
      .start            (runs_start),
      .start_addr       (runs_addr),
      .start_word       (runs_word),
      .start_fill       (runs_fill),
      .lead_clip        (query_start),
      .trail_clip       (trail_clip_q),
      .limit            (region_top),
      .done             (runs_done),
      .run_count        (run_count),
      .penalty          (penalty),
      .penalty_count    (penalty_count),
      .item_overflow    (item_overflow),
      .area_overflow    (runs_overflow),
      .tbk_flt_run_valid(tbk_flt_run_valid),
      .flt_tbk_run_ready(flt_tbk_run_ready),
      .tbk_flt_run      (tbk_flt_run),
      .tbk_flt_pen_valid(tbk_flt_pen_valid),
      .flt_tbk_pen_ready(flt_tbk_pen_ready),
      .tbk_flt_pen      (tbk_flt_pen),
      .glb_req          (client_req[HSL_FLT_PORT_RUNS]),
      .glb_addr         (client_addr[HSL_FLT_PORT_RUNS*GA+:GA]),
      .glb_wdata        (client_wdata[HSL_FLT_PORT_RUNS*HSL_DATA_W+:HSL_DATA_W]),
      .glb_gnt          (client_gnt[HSL_FLT_PORT_RUNS])
  );

  assign client_we[HSL_FLT_PORT_RUNS] = 1'b1;

  // RECORD HEADER FIELDS
  reg [HSL_RH_W-1:0] fields;
  reg [         7:0] flags;

  always @(*) begin
    flags = 8'd0;
    flags[HSL_RFLAG_OVERFLOW] = item_overflow;
    flags[HSL_RFLAG_PATH_TRUNC] = path_truncated;
    flags[HSL_RFLAG_UNMAPPED] = unmapped;
    flags[HSL_RFLAG_NO_SECOND] = no_second;

    fields = {HSL_RH_W{1'b0}};
    fields[HSL_RH_READ_ID_LSB+:32] = tctx_q[HSL_TCTX_READ_ID_LSB+:32];
    fields[HSL_RH_FLAGS_LSB+:8] = flags;
    fields[HSL_RH_TILE_INDEX_LSB+:HSL_TILE_IDX_W] = tctx_q[HSL_TCTX_INDEX_LSB+:HSL_TILE_IDX_W];
    if (!unmapped) begin
      fields[HSL_RH_MAPQ_LSB+:8] = mapq;
      fields[HSL_RH_SCORE_LSB+:32] = {{8{best_score[HSL_SCORE_W-1]}}, best_score};
      fields[HSL_RH_SECOND_LSB+:32] = {{8{second_score[HSL_SCORE_W-1]}}, second_score};
      fields[HSL_RH_QUERY_START_LSB+:32] = query_start;
      fields[HSL_RH_QUERY_END_LSB+:32] = query_end;
      fields[HSL_RH_PATH_COUNT_LSB+:32] = path_count;
      fields[HSL_RH_CIGAR_COUNT_LSB+:32] = run_count;
      fields[HSL_RH_PENALTY_LSB+:32] = penalty;
      fields[HSL_RH_CHAIN_COUNT_LSB+:16] = best_chains;
      fields[HSL_RH_ITEM_COUNT_LSB+:16] = item_count;
      fields[HSL_RH_REF_START_LSB+:16] = ref_start;
      fields[HSL_RH_REF_END_LSB+:16] = ref_end;
    end
  end

  // WRITEBACK
  wire                    wb_done;
  wire [  HSL_TCTX_W-1:0] wb_tctx;
  wire                    wb_same_tile;
  wire                    wb_bad_anchors;
  wire                    wb_bare;
  wire [HSL_STATUS_W-1:0] wb_status;
  wire [          GA-1:0] wb_area;

  // A header-only record of a tile that never executed takes the base of
  // its own IR half. A tile that ran with anchors out of order drops its
  // results and writes a header-only record from its IR half, as does an
  // overflowed one.
  assign wb_tctx = cmd_tctx;
  assign wb_same_tile = (seq_xcmd[HSL_XCMD_STATUS_LSB+:HSL_STATUS_W] == HSL_REC_OK);
  assign wb_bad_anchors = wb_same_tile && order_error;
  assign wb_bare = wb_bad_anchors || (wb_same_tile && (tile_overflow || path_overflow ||
      runs_overflow));
  assign wb_status = wb_bad_anchors ? HSL_REC_BAD_ANCHORS :
      seq_xcmd[HSL_XCMD_STATUS_LSB+:HSL_STATUS_W];
  assign wb_area = wb_same_tile ? area_base : cmd_tctx[HSL_TCTX_IR_BASE_LSB+:GA];

  hsl_flt_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .start(take_wb),
      .tctx(wb_tctx),
      .status_in(wb_status),
      .job_tag(cmd_job[HSL_JD_TAG_LSB+:HSL_JD_TAG_W]),
      .fields(fields),
      .path_count(unmapped ? 32'd0 : path_count),
      .cigar_count(unmapped ? 32'd0 : run_count),
      .ir_overflow(wb_same_tile && (tile_overflow || path_overflow || runs_overflow)),
      .area_base(wb_bare ? ir_base : wb_area),
      .idle(wb_idle),
      .done(wb_done),
      .flt_dma_wr_req_valid(flt_dma_wr_req_valid),
      .dma_flt_wr_req_ready(dma_flt_wr_req_ready),
      .flt_dma_wr_req(flt_dma_wr_req),
      .dma_flt_wr_done_valid(dma_flt_wr_done_valid),
      .flt_dma_wr_done_ready(flt_dma_wr_done_ready),
      .dma_wr_done(dma_wr_done),
      .flt_seq_tile_valid(flt_seq_tile_valid),
      .seq_flt_tile_ready(seq_flt_tile_ready),
      .flt_seq_tile(flt_seq_tile),
      .glb_req(client_req[HSL_FLT_PORT_WB]),
      .glb_addr(client_addr[HSL_FLT_PORT_WB*GA+:GA]),
      .glb_wdata(client_wdata[HSL_FLT_PORT_WB*HSL_DATA_W+:HSL_DATA_W]),
      .glb_gnt(client_gnt[HSL_FLT_PORT_WB])
  );

  assign client_we[HSL_FLT_PORT_WB] = 1'b1;

  // DONE
  // Execute and writeback answer on one stream, the execute answer first.
  wire exec_done;

  assign exec_done = lc_done || edit_done || gc_done || align_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_busy_q <= 1'b0;
      exec_done_q <= 1'b0;
      exec_op_q <= HSL_OP_LC;
      wb_done_q <= 1'b0;
      release_answer_q <= 1'b0;
    end else begin
      if (take_lc || take_edit || take_gc || take_align) begin
        exec_busy_q <= 1'b1;
        exec_op_q   <= cmd_op;
      end else if (take_other || (take_release && !exec_busy_q)) begin
        exec_done_q <= 1'b1;
        exec_op_q   <= cmd_op;
      end else if (take_release) begin
        release_answer_q <= 1'b1;
      end
      if (exec_done) begin
        exec_busy_q <= 1'b0;
        exec_done_q <= 1'b1;
      end
      if (flt_seq_done_valid && seq_flt_done_ready && exec_done_q) begin
        exec_done_q <= 1'b0;
        if (release_answer_q) begin
          release_answer_q <= 1'b0;
          exec_done_q      <= 1'b1;
          exec_op_q        <= HSL_OP_RELEASE;
        end
      end
      if (wb_done) begin
        wb_done_q <= 1'b1;
      end else if (flt_seq_done_valid && seq_flt_done_ready && !exec_done_q) begin
        wb_done_q <= 1'b0;
      end
    end
  end

  assign flt_seq_done_valid = exec_done_q || wb_done_q;
  assign flt_seq_done_op = exec_done_q ? exec_op_q : HSL_OP_WRITEBACK;

  wire unused_ok = &{1'b0, GLB_ROW_W[0], ir_words[0]};

endmodule

// Tile sequencer: jobs, tile descriptors, Load, Execute, topology prefetch and row feeding.
module hsl_seq #(
    parameter integer ROWS      = 16,
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
    cmd_job_ctx,
    cmd_job_live,
    cmd_seq_job_valid,
    seq_cmd_job_ready,
    cmd_seq_job_slot,
    cmd_seq_abort,
    seq_cmd_tile_valid,
    cmd_seq_tile_ready,
    seq_cmd_tile,
    seq_cmd_job_valid,
    cmd_seq_job_done_ready,
    seq_cmd_job,
    seq_dma_td_req_valid,
    dma_seq_td_req_ready,
    seq_dma_td_req,
    dma_seq_td_valid,
    seq_dma_td_ready,
    dma_rd_data,
    dma_rd_resp,
    dma_rd_last,
    dma_rd_tag,
    seq_dma_load_req_valid,
    dma_seq_load_req_ready,
    seq_dma_load_req,
    seq_dma_pf_req_valid,
    dma_seq_pf_req_ready,
    seq_dma_pf_req,
    dma_seq_done_valid,
    seq_dma_done_ready,
    dma_rd_done,
    glb_fill_valid,
    glb_fill_addr,
    glb_fill_magic,
    glb_query_req,
    glb_query_we,
    glb_query_addr,
    glb_query_wdata,
    glb_query_gnt,
    glb_query_rvalid,
    glb_query_rdata,
    glb_path_req,
    glb_path_we,
    glb_path_addr,
    glb_path_wdata,
    glb_path_gnt,
    glb_path_rvalid,
    glb_path_rdata,
    seq_xcmd,
    seq_pea_cmd_valid,
    pea_seq_cmd_ready,
    pea_seq_done_valid,
    seq_pea_done_ready,
    pea_seq_done_op,
    seq_pea_mode,
    seq_gpf_cmd_valid,
    gpf_seq_cmd_ready,
    gpf_seq_done_valid,
    seq_gpf_done_ready,
    seq_gpf_swap,
    seq_flt_cmd_valid,
    flt_seq_cmd_ready,
    flt_seq_done_valid,
    seq_flt_done_ready,
    flt_seq_done_op,
    seq_tbk_cmd_valid,
    tbk_seq_cmd_ready,
    tbk_seq_done_valid,
    seq_tbk_done_ready,
    flt_seq_item_valid,
    seq_flt_item_ready,
    flt_seq_item,
    seq_pea_item_valid,
    pea_seq_item_ready,
    seq_pea_item,
    seq_pea_sbuf_we,
    seq_pea_sbuf_path,
    seq_pea_sbuf_slot,
    seq_pea_sbuf_addr,
    seq_pea_sbuf_data,
    pea_seq_row_busy,
    flt_seq_tile_valid,
    seq_flt_tile_ready,
    flt_seq_tile,
    seq_prf_stall,
    seq_prf_issue,
    seq_prf_issue_mode,
    seq_prf_tile_done
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_regs.vh"

  input wire clk;
  input wire rst_n;

  // JOBS AND RESULTS
  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;
  input wire [HSL_NUM_SLOTS-1:0] cmd_job_live;
  input wire cmd_seq_job_valid;
  output wire seq_cmd_job_ready;
  input wire [HSL_SLOT_W-1:0] cmd_seq_job_slot;
  input wire [HSL_NUM_SLOTS-1:0] cmd_seq_abort;
  output wire seq_cmd_tile_valid;
  input wire cmd_seq_tile_ready;
  output wire [HSL_TRES_W-1:0] seq_cmd_tile;
  output wire seq_cmd_job_valid;
  input wire cmd_seq_job_done_ready;
  output wire [HSL_JRES_W-1:0] seq_cmd_job;

  // DMA READ CLIENTS
  output wire seq_dma_td_req_valid;
  input wire dma_seq_td_req_ready;
  output wire [HSL_DREQ_W-1:0] seq_dma_td_req;
  input wire dma_seq_td_valid;
  output wire seq_dma_td_ready;
  input wire [HSL_DATA_W-1:0] dma_rd_data;
  input wire [HSL_AXI_RESP_W-1:0] dma_rd_resp;
  input wire dma_rd_last;
  input wire [HSL_DREQ_TAG_W-1:0] dma_rd_tag;
  output wire seq_dma_load_req_valid;
  input wire dma_seq_load_req_ready;
  output wire [HSL_DREQ_W-1:0] seq_dma_load_req;
  output wire seq_dma_pf_req_valid;
  input wire dma_seq_pf_req_ready;
  output wire [HSL_DREQ_W-1:0] seq_dma_pf_req;
  input wire [HSL_DMA_RD_FILL_CLIENTS-1:0] dma_seq_done_valid;
  output wire [HSL_DMA_RD_FILL_CLIENTS-1:0] seq_dma_done_ready;
  input wire [HSL_DDONE_W-1:0] dma_rd_done;

  // BUFFER FILL WRITES
  input wire glb_fill_valid;
  input wire [HSL_GLB_ADDR_W-1:0] glb_fill_addr;
  input wire [HSL_BH_FIELD_W-1:0] glb_fill_magic;

  // FEEDER BUFFER PORTS
  output wire glb_query_req;
  output wire glb_query_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_query_addr;
  output wire [HSL_DATA_W-1:0] glb_query_wdata;
  input wire glb_query_gnt;
  input wire glb_query_rvalid;
  input wire [HSL_DATA_W-1:0] glb_query_rdata;
  output wire glb_path_req;
  output wire glb_path_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_path_addr;
  output wire [HSL_DATA_W-1:0] glb_path_wdata;
  input wire glb_path_gnt;
  input wire glb_path_rvalid;
  input wire [HSL_DATA_W-1:0] glb_path_rdata;

  // EXECUTE OPERATIONS
  output wire [HSL_XCMD_W-1:0] seq_xcmd;
  output wire seq_pea_cmd_valid;
  input wire pea_seq_cmd_ready;
  input wire pea_seq_done_valid;
  output wire seq_pea_done_ready;
  input wire [HSL_OP_W-1:0] pea_seq_done_op;
  output wire [HSL_MODE_W-1:0] seq_pea_mode;
  output wire seq_gpf_cmd_valid;
  input wire gpf_seq_cmd_ready;
  input wire gpf_seq_done_valid;
  output wire seq_gpf_done_ready;
  output wire seq_gpf_swap;
  output wire seq_flt_cmd_valid;
  input wire flt_seq_cmd_ready;
  input wire flt_seq_done_valid;
  output wire seq_flt_done_ready;
  input wire [HSL_OP_W-1:0] flt_seq_done_op;
  output wire seq_tbk_cmd_valid;
  input wire tbk_seq_cmd_ready;
  input wire tbk_seq_done_valid;
  output wire seq_tbk_done_ready;

  // ROW ITEMS AND SEQUENCE BUFFERS
  input wire flt_seq_item_valid;
  output wire seq_flt_item_ready;
  input wire [HSL_ITEM_W-1:0] flt_seq_item;
  output wire [ROWS-1:0] seq_pea_item_valid;
  input wire [ROWS-1:0] pea_seq_item_ready;
  output wire [HSL_ITEM_W-1:0] seq_pea_item;
  output wire [ROWS-1:0] seq_pea_sbuf_we;
  output wire seq_pea_sbuf_path;
  output wire seq_pea_sbuf_slot;
  output wire [HSL_SBUF_ADDR_W-1:0] seq_pea_sbuf_addr;
  output wire [HSL_DATA_W-1:0] seq_pea_sbuf_data;
  input wire [ROWS-1:0] pea_seq_row_busy;

  // TILE RESULTS FROM WRITEBACK
  input wire flt_seq_tile_valid;
  output wire seq_flt_tile_ready;
  input wire [HSL_TRES_W-1:0] flt_seq_tile;

  // PERFORMANCE EVENTS
  output wire [HSL_PRF_STALLS-1:0] seq_prf_stall;
  output wire seq_prf_issue;  // an array command or an item taken by a row
  output wire [HSL_MODE_W-1:0] seq_prf_issue_mode;
  output wire seq_prf_tile_done;

  // JOB STATE
  wire                                td_valid;
  wire                                td_ready;
  wire [              HSL_SLOT_W-1:0] td_slot;
  wire [          HSL_TILE_IDX_W-1:0] td_index;
  wire [                HSL_TD_W-1:0] td_desc;
  wire [                         1:0] td_resp;
  wire [HSL_SLOT_W*HSL_NUM_SLOTS-1:0] order_slots;
  wire [                         1:0] order_count;
  wire [           HSL_NUM_SLOTS-1:0] job_kill;
  wire [           HSL_NUM_SLOTS-1:0] job_split_change;
  wire                                pf_fail_valid;
  wire [              HSL_SLOT_W-1:0] pf_fail_slot;
  wire [                         1:0] pf_fail_resp;
  wire                                pf_fail_format;
  wire [           HSL_NUM_SLOTS-1:0] pf_busy;
  wire [           HSL_NUM_SLOTS-1:0] topo_ready;
  wire                                load_drop_valid;
  wire [              HSL_SLOT_W-1:0] load_drop_slot;
  wire                                exec_drop_valid;
  wire [              HSL_SLOT_W-1:0] exec_drop_slot;
  wire                                local_tile_valid;
  wire                                local_tile_ready;
  wire [              HSL_TRES_W-1:0] local_tile;
  wire                                job_done_valid;

  assign job_done_valid = seq_cmd_job_valid && cmd_seq_job_done_ready;
  assign seq_dma_done_ready = 2'b11;

  hsl_seq_jobs u_jobs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_job_ctx           (cmd_job_ctx),
      .cmd_seq_job_valid     (cmd_seq_job_valid),
      .seq_cmd_job_ready     (seq_cmd_job_ready),
      .cmd_seq_job_slot      (cmd_seq_job_slot),
      .cmd_seq_abort         (cmd_seq_abort),
      .seq_dma_td_req_valid  (seq_dma_td_req_valid),
      .dma_seq_td_req_ready  (dma_seq_td_req_ready),
      .seq_dma_td_req        (seq_dma_td_req),
      .dma_seq_td_valid      (dma_seq_td_valid),
      .seq_dma_td_ready      (seq_dma_td_ready),
      .dma_rd_data           (dma_rd_data),
      .dma_rd_resp           (dma_rd_resp),
      .dma_rd_last           (dma_rd_last),
      .td_valid              (td_valid),
      .td_ready              (td_ready),
      .td_slot               (td_slot),
      .td_index              (td_index),
      .td_desc               (td_desc),
      .td_resp               (td_resp),
      .order_slots           (order_slots),
      .order_count           (order_count),
      .job_kill              (job_kill),
      .job_split_change      (job_split_change),
      .pf_fail_valid         (pf_fail_valid),
      .pf_fail_slot          (pf_fail_slot),
      .pf_fail_resp          (pf_fail_resp),
      .pf_fail_format        (pf_fail_format),
      .pf_busy               (pf_busy),
      .load_drop_valid       (load_drop_valid),
      .load_drop_slot        (load_drop_slot),
      .exec_drop_valid       (exec_drop_valid),
      .exec_drop_slot        (exec_drop_slot),
      .local_tile_valid      (local_tile_valid),
      .local_tile_ready      (local_tile_ready),
      .local_tile            (local_tile),
      .flt_seq_tile_valid    (flt_seq_tile_valid),
      .seq_flt_tile_ready    (seq_flt_tile_ready),
      .flt_seq_tile          (flt_seq_tile),
      .seq_cmd_tile_valid    (seq_cmd_tile_valid),
      .cmd_seq_tile_ready    (cmd_seq_tile_ready),
      .seq_cmd_tile          (seq_cmd_tile),
      .seq_prf_tile_done     (seq_prf_tile_done),
      .seq_cmd_job_valid     (seq_cmd_job_valid),
      .cmd_seq_job_done_ready(cmd_seq_job_done_ready),
      .seq_cmd_job           (seq_cmd_job)
  );

  // LOAD
  wire                    ready_valid;
  wire                    ready_ready;
  wire [  HSL_TCTX_W-1:0] ready_tctx;
  wire                    ready_header_only;
  wire [HSL_STATUS_W-1:0] ready_status;
  wire                    anchor_release_valid;
  wire                    anchor_release_parity;
  wire                    seq_release_valid;
  wire                    seq_release_parity;
  wire                    load_busy;
  wire                    stall_dma;

  hsl_seq_load #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_load (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_job_ctx           (cmd_job_ctx),
      .td_valid              (td_valid),
      .td_ready              (td_ready),
      .td_slot               (td_slot),
      .td_index              (td_index),
      .td_desc               (td_desc),
      .td_resp               (td_resp),
      .job_kill              (job_kill),
      .job_split_change      (job_split_change),
      .head_valid            (order_count != 2'd0),
      .head_slot             (order_slots[HSL_SLOT_W-1:0]),
      .topo_ready            (topo_ready),
      .seq_dma_load_req_valid(seq_dma_load_req_valid),
      .dma_seq_load_req_ready(dma_seq_load_req_ready),
      .seq_dma_load_req      (seq_dma_load_req),
      .load_done_valid       (dma_seq_done_valid[0]),
      .load_done             (dma_rd_done),
      .anchor_release_valid  (anchor_release_valid),
      .anchor_release_parity (anchor_release_parity),
      .seq_release_valid     (seq_release_valid),
      .seq_release_parity    (seq_release_parity),
      .ready_valid           (ready_valid),
      .ready_ready           (ready_ready),
      .ready_tctx            (ready_tctx),
      .ready_header_only     (ready_header_only),
      .ready_status          (ready_status),
      .local_tile_valid      (local_tile_valid),
      .local_tile_ready      (local_tile_ready),
      .local_tile            (local_tile),
      .load_drop_valid       (load_drop_valid),
      .load_drop_slot        (load_drop_slot),
      .busy                  (load_busy),
      .stall_dma             (stall_dma)
  );

  // TOPOLOGY
  wire [    HSL_SLOT_W-1:0] exec_slot;
  wire                      exec_topo_ready;
  wire                      exec_topo_half;
  wire [HSL_GLB_ADDR_W-1:0] exec_topo_base;
  wire                      exec_start;
  wire                      topo_changed;

  hsl_seq_topo #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_topo (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_job_ctx         (cmd_job_ctx),
      .order_slots         (order_slots),
      .order_count         (order_count),
      .job_kill            (job_kill),
      .cmd_seq_abort       (cmd_seq_abort),
      .job_split_change    (job_split_change),
      .job_done_valid      (job_done_valid),
      .job_done_slot       (seq_cmd_job[HSL_JRES_SLOT_LSB+:HSL_SLOT_W]),
      .pf_busy             (pf_busy),
      .topo_ready          (topo_ready),
      .pf_fail_valid       (pf_fail_valid),
      .pf_fail_slot        (pf_fail_slot),
      .pf_fail_resp        (pf_fail_resp),
      .pf_fail_format      (pf_fail_format),
      .seq_dma_pf_req_valid(seq_dma_pf_req_valid),
      .dma_seq_pf_req_ready(dma_seq_pf_req_ready),
      .seq_dma_pf_req      (seq_dma_pf_req),
      .pf_done_valid       (dma_seq_done_valid[1]),
      .pf_done             (dma_rd_done),
      .fill_valid          (glb_fill_valid),
      .fill_addr           (glb_fill_addr),
      .fill_magic          (glb_fill_magic),
      .exec_slot           (exec_slot),
      .exec_topo_ready     (exec_topo_ready),
      .exec_topo_half      (exec_topo_half),
      .exec_topo_base      (exec_topo_base),
      .exec_start          (exec_start),
      .seq_gpf_swap        (seq_gpf_swap),
      .topo_changed        (topo_changed)
  );

  // EXECUTE
  wire [HSL_GLB_ADDR_W-1:0] active_topo_base;
  wire                      item_req_valid;
  wire [    HSL_MODE_W-1:0] item_req_mode;
  wire                      item_grant;
  wire                      item_pending;
  wire                      item_issue;
  wire                      items_idle;
  wire                      stall_gpf_wait;
  wire                      stall_mode;

  hsl_seq_exec u_exec (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ready_valid          (ready_valid),
      .ready_ready          (ready_ready),
      .ready_tctx           (ready_tctx),
      .ready_header_only    (ready_header_only),
      .ready_status         (ready_status),
      .load_busy            (load_busy),
      .job_kill             (job_kill),
      .exec_slot            (exec_slot),
      .exec_topo_ready      (exec_topo_ready),
      .exec_topo_half       (exec_topo_half),
      .exec_topo_base       (exec_topo_base),
      .exec_start           (exec_start),
      .active_topo_base     (active_topo_base),
      .seq_xcmd             (seq_xcmd),
      .seq_pea_cmd_valid    (seq_pea_cmd_valid),
      .pea_seq_cmd_ready    (pea_seq_cmd_ready),
      .pea_seq_done_valid   (pea_seq_done_valid),
      .seq_pea_done_ready   (seq_pea_done_ready),
      .pea_seq_done_op      (pea_seq_done_op),
      .seq_gpf_cmd_valid    (seq_gpf_cmd_valid),
      .gpf_seq_cmd_ready    (gpf_seq_cmd_ready),
      .gpf_seq_done_valid   (gpf_seq_done_valid),
      .seq_gpf_done_ready   (seq_gpf_done_ready),
      .seq_flt_cmd_valid    (seq_flt_cmd_valid),
      .flt_seq_cmd_ready    (flt_seq_cmd_ready),
      .flt_seq_done_valid   (flt_seq_done_valid),
      .seq_flt_done_ready   (seq_flt_done_ready),
      .flt_seq_done_op      (flt_seq_done_op),
      .seq_tbk_cmd_valid    (seq_tbk_cmd_valid),
      .tbk_seq_cmd_ready    (tbk_seq_cmd_ready),
      .tbk_seq_done_valid   (tbk_seq_done_valid),
      .seq_tbk_done_ready   (seq_tbk_done_ready),
      .anchor_release_valid (anchor_release_valid),
      .anchor_release_parity(anchor_release_parity),
      .seq_release_valid    (seq_release_valid),
      .seq_release_parity   (seq_release_parity),
      .exec_drop_valid      (exec_drop_valid),
      .exec_drop_slot       (exec_drop_slot),
      .seq_pea_mode         (seq_pea_mode),
      .item_req_valid       (item_req_valid),
      .item_req_mode        (item_req_mode),
      .item_grant           (item_grant),
      .item_pending         (item_pending),
      .item_issue           (item_issue),
      .items_idle           (items_idle),
      .stall_gpf_wait       (stall_gpf_wait),
      .stall_mode           (stall_mode)
  );

  // ROW SCHEDULER
  wire                  query_cmd_valid;
  wire                  query_cmd_ready;
  wire [      ROWS-1:0] query_cmd_rows;
  wire                  query_cmd_slot;
  wire [HSL_ITEM_W-1:0] query_cmd_item;
  wire                  path_cmd_valid;
  wire                  path_cmd_ready;
  wire [      ROWS-1:0] path_cmd_rows;
  wire                  path_cmd_slot;
  wire [HSL_ITEM_W-1:0] path_cmd_item;
  wire                  query_done_valid;
  wire [      ROWS-1:0] query_done_rows;
  wire                  path_done_valid;
  wire [      ROWS-1:0] path_done_rows;
  wire                  stall_glb;

  hsl_seq_sched #(
      .ROWS(ROWS)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .flt_seq_item_valid(flt_seq_item_valid),
      .seq_flt_item_ready(seq_flt_item_ready),
      .flt_seq_item      (flt_seq_item),
      .seq_pea_item_valid(seq_pea_item_valid),
      .pea_seq_item_ready(pea_seq_item_ready),
      .seq_pea_item      (seq_pea_item),
      .pea_seq_row_busy  (pea_seq_row_busy),
      .item_req_valid    (item_req_valid),
      .item_req_mode     (item_req_mode),
      .item_grant        (item_grant),
      .item_pending      (item_pending),
      .item_issue        (item_issue),
      .query_cmd_valid   (query_cmd_valid),
      .query_cmd_ready   (query_cmd_ready),
      .query_cmd_rows    (query_cmd_rows),
      .query_cmd_slot    (query_cmd_slot),
      .query_cmd_item    (query_cmd_item),
      .path_cmd_valid    (path_cmd_valid),
      .path_cmd_ready    (path_cmd_ready),
      .path_cmd_rows     (path_cmd_rows),
      .path_cmd_slot     (path_cmd_slot),
      .path_cmd_item     (path_cmd_item),
      .query_done_valid  (query_done_valid),
      .query_done_rows   (query_done_rows),
      .path_done_valid   (path_done_valid),
      .path_done_rows    (path_done_rows),
      .idle              (items_idle)
  );

  // FEEDER
  hsl_seq_feed #(
      .ROWS     (ROWS),
      .GLB_ROW_W(GLB_ROW_W)
  ) u_feed (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_job_ctx      (cmd_job_ctx),
      .query_cmd_valid  (query_cmd_valid),
      .query_cmd_ready  (query_cmd_ready),
      .query_cmd_rows   (query_cmd_rows),
      .query_cmd_slot   (query_cmd_slot),
      .query_cmd_item   (query_cmd_item),
      .path_cmd_valid   (path_cmd_valid),
      .path_cmd_ready   (path_cmd_ready),
      .path_cmd_rows    (path_cmd_rows),
      .path_cmd_slot    (path_cmd_slot),
      .path_cmd_item    (path_cmd_item),
      .query_done_valid (query_done_valid),
      .query_done_rows  (query_done_rows),
      .path_done_valid  (path_done_valid),
      .path_done_rows   (path_done_rows),
      .topo_base        (active_topo_base),
      .topo_clear       (seq_gpf_swap || topo_changed),
      .glb_query_req    (glb_query_req),
      .glb_query_we     (glb_query_we),
      .glb_query_addr   (glb_query_addr),
      .glb_query_wdata  (glb_query_wdata),
      .glb_query_gnt    (glb_query_gnt),
      .glb_query_rvalid (glb_query_rvalid),
      .glb_query_rdata  (glb_query_rdata),
      .glb_path_req     (glb_path_req),
      .glb_path_we      (glb_path_we),
      .glb_path_addr    (glb_path_addr),
      .glb_path_wdata   (glb_path_wdata),
      .glb_path_gnt     (glb_path_gnt),
      .glb_path_rvalid  (glb_path_rvalid),
      .glb_path_rdata   (glb_path_rdata),
      .seq_pea_sbuf_we  (seq_pea_sbuf_we),
      .seq_pea_sbuf_path(seq_pea_sbuf_path),
      .seq_pea_sbuf_slot(seq_pea_sbuf_slot),
      .seq_pea_sbuf_addr(seq_pea_sbuf_addr),
      .seq_pea_sbuf_data(seq_pea_sbuf_data),
      .stall_glb        (stall_glb)
  );

  // STALL CAUSES
  // The completion ring stall is counted by the command unit, and the ring
  // wait by the scratchpad.
  assign seq_prf_stall[HSL_PRF_STALL_GPF_WAIT-HSL_PRF_STALL_BASE]  = stall_gpf_wait;
  assign seq_prf_stall[HSL_PRF_STALL_SPAD_FULL-HSL_PRF_STALL_BASE] = 1'b0;
  assign seq_prf_stall[HSL_PRF_STALL_GLB-HSL_PRF_STALL_BASE]       = stall_glb;
  assign seq_prf_stall[HSL_PRF_STALL_DMA-HSL_PRF_STALL_BASE]       = stall_dma;
  assign seq_prf_stall[HSL_PRF_STALL_MODE-HSL_PRF_STALL_BASE]      = stall_mode;
  assign seq_prf_stall[HSL_PRF_STALL_CQ_FULL-HSL_PRF_STALL_BASE]   = 1'b0;

  // ARRAY ISSUES
  assign seq_prf_issue = (seq_pea_cmd_valid && pea_seq_cmd_ready) ||
      |(seq_pea_item_valid & pea_seq_item_ready);
  assign seq_prf_issue_mode = seq_pea_mode;

  // The job slots are tracked from the job hand-over, and the descriptor
  // read's tag is not needed because responses arrive in request order.
  wire unused_inputs;

  assign unused_inputs = ^{cmd_job_live, dma_rd_tag};

endmodule

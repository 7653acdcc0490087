logic clk = 1'b0;
logic rst_n = 1'b0;
always #5 clk = ~clk;

// DUT PORTS
logic [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx = '0;
logic [HSL_XCMD_W-1:0] seq_xcmd = '0;
logic seq_flt_cmd_valid = 1'b0;
logic flt_seq_cmd_ready;
logic flt_seq_done_valid;
logic seq_flt_done_ready = 1'b1;
logic [2:0] flt_seq_done_op;
logic flt_seq_item_valid;
logic seq_flt_item_ready = 1'b0;
logic [HSL_ITEM_W-1:0] flt_seq_item;
logic flt_seq_tile_valid;
logic seq_flt_tile_ready = 1'b0;
logic [HSL_TRES_W-1:0] flt_seq_tile;
logic pea_flt_anchor_valid = 1'b0;
logic flt_pea_anchor_ready;
logic [HSL_ARES_W-1:0] pea_flt_anchor = '0;
logic pea_flt_chain_valid = 1'b0;
logic flt_pea_chain_ready;
logic [HSL_CHAIN_W-1:0] pea_flt_chain = '0;
logic pea_flt_lc_last = 1'b0;
logic flt_pea_gc_valid;
logic pea_flt_gc_ready = 1'b0;
logic [HSL_GCI_W-1:0] flt_pea_gc;
logic pea_flt_gcr_valid = 1'b0;
logic flt_pea_gcr_ready;
logic [HSL_GCR_W-1:0] pea_flt_gcr = '0;
logic pea_flt_ed_valid = 1'b0;
logic flt_pea_ed_ready;
logic [HSL_EDR_W-1:0] pea_flt_ed = '0;
logic [12:0] flt_gpf_chain_count;
logic flt_gpf_chain_closed;
logic flt_gpf_overflow;
logic gpf_flt_pair_valid = 1'b0;
logic flt_gpf_pair_ready;
logic [HSL_PAIR_W-1:0] gpf_flt_pair = '0;
logic tbk_flt_run_valid = 1'b0;
logic flt_tbk_run_ready;
logic [2*HSL_CRUN_W-1:0] tbk_flt_run = '0;
logic tbk_flt_pen_valid = 1'b0;
logic flt_tbk_pen_ready;
logic [HSL_IPEN_W-1:0] tbk_flt_pen = '0;
logic glb_req;
logic glb_we;
logic [15:0] glb_addr;
logic [255:0] glb_wdata;
logic glb_gnt = 1'b0;
logic glb_rvalid = 1'b0;
logic [255:0] glb_rdata = '0;
logic glb_edit_req;
logic [15:0] glb_edit_addr;
logic glb_edit_gnt = 1'b0;
logic glb_edit_rvalid = 1'b0;
logic [255:0] glb_edit_rdata = '0;
logic flt_dma_wr_req_valid;
logic dma_flt_wr_req_ready = 1'b0;
logic [HSL_DREQ_W-1:0] flt_dma_wr_req;
logic dma_flt_wr_done_valid = 1'b0;
logic flt_dma_wr_done_ready;
logic [HSL_DDONE_W-1:0] dma_wr_done = '0;

hsl_flt #(
    .ROWS     (ROWS),
    .GLB_ROW_W(GLB_ROW_W)
) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_job_ctx          (cmd_job_ctx),
    .seq_xcmd             (seq_xcmd),
    .seq_flt_cmd_valid    (seq_flt_cmd_valid),
    .flt_seq_cmd_ready    (flt_seq_cmd_ready),
    .flt_seq_done_valid   (flt_seq_done_valid),
    .seq_flt_done_ready   (seq_flt_done_ready),
    .flt_seq_done_op      (flt_seq_done_op),
    .flt_seq_item_valid   (flt_seq_item_valid),
    .seq_flt_item_ready   (seq_flt_item_ready),
    .flt_seq_item         (flt_seq_item),
    .flt_seq_tile_valid   (flt_seq_tile_valid),
    .seq_flt_tile_ready   (seq_flt_tile_ready),
    .flt_seq_tile         (flt_seq_tile),
    .pea_flt_anchor_valid (pea_flt_anchor_valid),
    .flt_pea_anchor_ready (flt_pea_anchor_ready),
    .pea_flt_anchor       (pea_flt_anchor),
    .pea_flt_chain_valid  (pea_flt_chain_valid),
    .flt_pea_chain_ready  (flt_pea_chain_ready),
    .pea_flt_chain        (pea_flt_chain),
    .pea_flt_lc_last      (pea_flt_lc_last),
    .flt_pea_gc_valid     (flt_pea_gc_valid),
    .pea_flt_gc_ready     (pea_flt_gc_ready),
    .flt_pea_gc           (flt_pea_gc),
    .pea_flt_gcr_valid    (pea_flt_gcr_valid),
    .flt_pea_gcr_ready    (flt_pea_gcr_ready),
    .pea_flt_gcr          (pea_flt_gcr),
    .pea_flt_ed_valid     (pea_flt_ed_valid),
    .flt_pea_ed_ready     (flt_pea_ed_ready),
    .pea_flt_ed           (pea_flt_ed),
    .flt_gpf_chain_count  (flt_gpf_chain_count),
    .flt_gpf_chain_closed (flt_gpf_chain_closed),
    .flt_gpf_overflow     (flt_gpf_overflow),
    .gpf_flt_pair_valid   (gpf_flt_pair_valid),
    .flt_gpf_pair_ready   (flt_gpf_pair_ready),
    .gpf_flt_pair         (gpf_flt_pair),
    .gpf_flt_overflow     (1'b0),
    .tbk_flt_run_valid    (tbk_flt_run_valid),
    .flt_tbk_run_ready    (flt_tbk_run_ready),
    .tbk_flt_run          (tbk_flt_run),
    .tbk_flt_pen_valid    (tbk_flt_pen_valid),
    .flt_tbk_pen_ready    (flt_tbk_pen_ready),
    .tbk_flt_pen          (tbk_flt_pen),
    .glb_req              (glb_req),
    .glb_we               (glb_we),
    .glb_addr             (glb_addr),
    .glb_wdata            (glb_wdata),
    .glb_gnt              (glb_gnt),
    .glb_rvalid           (glb_rvalid),
    .glb_rdata            (glb_rdata),
    .glb_edit_req         (glb_edit_req),
    .glb_edit_addr        (glb_edit_addr),
    .glb_edit_gnt         (glb_edit_gnt),
    .glb_edit_rvalid      (glb_edit_rvalid),
    .glb_edit_rdata       (glb_edit_rdata),
    .glb_edit_own         (),
    .flt_dma_wr_req_valid (flt_dma_wr_req_valid),
    .dma_flt_wr_req_ready (dma_flt_wr_req_ready),
    .flt_dma_wr_req       (flt_dma_wr_req),
    .dma_flt_wr_done_valid(dma_flt_wr_done_valid),
    .flt_dma_wr_done_ready(flt_dma_wr_done_ready),
    .dma_wr_done          (dma_wr_done)

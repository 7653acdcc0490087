// Top level of the Hamsterley-S2G sequence-to-graph mapping block.
module hsl_top #(
    parameter integer ROWS = 16,  // PE rows: 16 large, 4 small
    parameter integer GLB_ROW_W = 10  // log2 words per buffer bank: 10 large, 8 small
) (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    irq
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_regs.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;

  // AXI4-LITE SLAVE
  input wire [HSL_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [HSL_AXI_PROT_W-1:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [HSL_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [HSL_AXIL_STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [HSL_AXI_RESP_W-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [HSL_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [HSL_AXI_PROT_W-1:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [HSL_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [HSL_AXI_RESP_W-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // AXI4 MASTER
  output wire [HSL_AXI_ID_W-1:0] m_axi_awid;
  output wire [HSL_ADDR_W-1:0] m_axi_awaddr;
  output wire [HSL_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [HSL_AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [HSL_AXI_BURST_W-1:0] m_axi_awburst;
  output wire [HSL_AXI_CACHE_W-1:0] m_axi_awcache;
  output wire [HSL_AXI_PROT_W-1:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [HSL_DATA_W-1:0] m_axi_wdata;
  output wire [HSL_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [HSL_AXI_ID_W-1:0] m_axi_bid;
  input wire [HSL_AXI_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [HSL_AXI_ID_W-1:0] m_axi_arid;
  output wire [HSL_ADDR_W-1:0] m_axi_araddr;
  output wire [HSL_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [HSL_AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [HSL_AXI_BURST_W-1:0] m_axi_arburst;
  output wire [HSL_AXI_CACHE_W-1:0] m_axi_arcache;
  output wire [HSL_AXI_PROT_W-1:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [HSL_AXI_ID_W-1:0] m_axi_rid;
  input wire [HSL_DATA_W-1:0] m_axi_rdata;
  input wire [HSL_AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  output wire irq;

  localparam integer WINDOW = HSL_PE_PER_ROW * ROWS;
  localparam integer WALKERS = (ROWS + HSL_TBK_GROUP_ROWS - 1) / HSL_TBK_GROUP_ROWS;  // traceback walkers
  localparam integer NP = HSL_GLB_PORTS;
  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer GD = HSL_DATA_W;

  // RESET
  wire rst_sync_n;

  hsl_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // JOB CONTEXTS
  wire [     HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;
  wire [                HSL_NUM_SLOTS-1:0] cmd_job_live;
  wire                                     cmd_seq_job_valid;
  wire                                     seq_cmd_job_ready;
  wire [                   HSL_SLOT_W-1:0] cmd_seq_job_slot;
  wire [                HSL_NUM_SLOTS-1:0] cmd_seq_abort;
  wire [                HSL_NUM_SLOTS-1:0] cmd_dma_rd_kill;
  wire                                     seq_cmd_tile_valid;
  wire                                     cmd_seq_tile_ready;
  wire [                   HSL_TRES_W-1:0] seq_cmd_tile;
  wire                                     seq_cmd_job_valid;
  wire                                     cmd_seq_job_done_ready;
  wire [                   HSL_JRES_W-1:0] seq_cmd_job;

  // DMA CLIENTS
  wire [           HSL_DMA_RD_CLIENTS-1:0] dma_rd_req_valid;
  wire [           HSL_DMA_RD_CLIENTS-1:0] dma_rd_req_ready;
  wire [HSL_DMA_RD_CLIENTS*HSL_DREQ_W-1:0] dma_rd_req;
  wire [                              1:0] dma_rd_valid;
  wire [                              1:0] dma_rd_ready;
  wire [                           GD-1:0] dma_rd_data;
  wire [                              1:0] dma_rd_resp;
  wire                                     dma_rd_last;
  wire [               HSL_DREQ_TAG_W-1:0] dma_rd_tag;
  wire [                              1:0] dma_rd_done_valid;
  wire [                              1:0] dma_rd_done_ready;
  wire [                  HSL_DDONE_W-1:0] dma_rd_done;
  wire [           HSL_DMA_WR_CLIENTS-1:0] dma_wr_req_valid;
  wire [           HSL_DMA_WR_CLIENTS-1:0] dma_wr_req_ready;
  wire [HSL_DMA_WR_CLIENTS*HSL_DREQ_W-1:0] dma_wr_req;
  wire [                           GD-1:0] dma_wr_inline_data;
  wire [           HSL_DMA_WR_CLIENTS-1:0] dma_wr_done_valid;
  wire [           HSL_DMA_WR_CLIENTS-1:0] dma_wr_done_ready;
  wire [                  HSL_DDONE_W-1:0] dma_wr_done;

  // GLOBAL BUFFER PORTS
  wire [                           NP-1:0] glb_req;
  wire [                        NP*GA-1:0] glb_addr;
  wire [                           NP-1:0] glb_gnt;
  // The buffer takes write data only from its writing ports and returns
  // read data only to its reading ports, so the other payloads stay open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                           NP-1:0] glb_rvalid;
  wire [                           NP-1:0] glb_we;
  wire [                        NP*GD-1:0] glb_wdata;
  wire [                        NP*GD-1:0] glb_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             HSL_GLB_WE_PORTS-1:0] glb_port_we;
  wire [       HSL_GLB_WRITE_PORTS*GD-1:0] glb_port_wdata;
  wire [           HSL_GLB_READ_PORTS-1:0] glb_port_rvalid;
  wire [        HSL_GLB_READ_PORTS*GD-1:0] glb_port_rdata;

  // PORT 2
  // The anchor stream reads in chaining mode and the edit-distance reader in
  // EDIT, which never overlap, so the port passes either request. The reader
  // follows its own grants to its words, and the anchor stream sees rvalid
  // only in the other cycles.
  wire                                     pea_glb_req;
  wire                                     pea_glb_we;
  wire [                           GA-1:0] pea_glb_addr;
  wire                                     pea_glb_gnt;
  wire                                     flt_glb_edit_req;
  wire [                           GA-1:0] flt_glb_edit_addr;
  wire                                     flt_glb_edit_gnt;
  wire                                     flt_glb_edit_own;
  wire                                     pea_glb_rvalid;

  assign glb_req[HSL_GLB_PORT_PEA] = pea_glb_req || flt_glb_edit_req;
  assign glb_we[HSL_GLB_PORT_PEA] = pea_glb_req && pea_glb_we;
  assign glb_addr[HSL_GLB_PORT_PEA*GA+:GA] = pea_glb_req ? pea_glb_addr : flt_glb_edit_addr;
  assign pea_glb_gnt = glb_gnt[HSL_GLB_PORT_PEA] && pea_glb_req;
  assign flt_glb_edit_gnt = glb_gnt[HSL_GLB_PORT_PEA] && !pea_glb_req;
  assign pea_glb_rvalid = glb_rvalid[HSL_GLB_PORT_PEA] && !flt_glb_edit_own;

  // Fill writes are watched by the sequencer for the bin image header.
  wire                                     glb_fill_valid;

  assign glb_fill_valid = glb_req[HSL_GLB_PORT_DMA_FILL] && glb_we[HSL_GLB_PORT_DMA_FILL] &&
      glb_gnt[HSL_GLB_PORT_DMA_FILL];

  // EXECUTE CONTROL
  wire                                                  seq_pea_cmd_valid;
  wire                                                  pea_seq_cmd_ready;
  wire [                                HSL_XCMD_W-1:0] seq_xcmd;
  wire                                                  pea_seq_done_valid;
  wire                                                  seq_pea_done_ready;
  wire [                                  HSL_OP_W-1:0] pea_seq_done_op;
  wire [                                HSL_MODE_W-1:0] seq_pea_mode;
  wire                                                  seq_gpf_cmd_valid;
  wire                                                  gpf_seq_cmd_ready;
  wire                                                  gpf_seq_done_valid;
  wire                                                  seq_gpf_done_ready;
  wire                                                  seq_gpf_swap;
  wire                                                  seq_flt_cmd_valid;
  wire                                                  flt_seq_cmd_ready;
  wire                                                  flt_seq_done_valid;
  wire                                                  seq_flt_done_ready;
  wire [                                  HSL_OP_W-1:0] flt_seq_done_op;
  wire                                                  seq_tbk_cmd_valid;
  wire                                                  tbk_seq_cmd_ready;
  wire                                                  tbk_seq_done_valid;
  wire                                                  seq_tbk_done_ready;

  // ROW ITEMS AND SEQUENCE BUFFERS
  wire                                                  flt_seq_item_valid;
  wire                                                  seq_flt_item_ready;
  wire [                                HSL_ITEM_W-1:0] flt_seq_item;
  wire [                                      ROWS-1:0] seq_pea_item_valid;
  wire [                                      ROWS-1:0] pea_seq_item_ready;
  wire [                                HSL_ITEM_W-1:0] seq_pea_item;
  wire [                                      ROWS-1:0] seq_pea_sbuf_we;
  wire                                                  seq_pea_sbuf_path;
  wire                                                  seq_pea_sbuf_slot;
  wire [                                           3:0] seq_pea_sbuf_addr;
  wire [                                        GD-1:0] seq_pea_sbuf_data;
  wire [                                      ROWS-1:0] pea_seq_row_busy;

  // TILE RESULTS FROM WRITEBACK
  wire                                                  flt_seq_tile_valid;
  wire                                                  seq_flt_tile_ready;
  wire [                                HSL_TRES_W-1:0] flt_seq_tile;

  // RANGE QUERY
  wire                                                  pea_rmq_clear;
  wire                                                  pea_rmq_upd_valid;
  wire [                          HSL_ANCHOR_IDX_W-1:0] pea_rmq_upd_index;
  wire [                                HSL_RKEY_W-1:0] pea_rmq_upd_key;
  wire                                                  pea_rmq_qry_valid;
  wire [                          HSL_ANCHOR_IDX_W-1:0] pea_rmq_qry_index;
  wire [                          HSL_ANCHOR_IDX_W-1:0] pea_rmq_qry_first;
  wire                                                  rmq_pea_res_valid;
  wire                                                  rmq_pea_res_found;
  wire [                                HSL_RKEY_W-1:0] rmq_pea_res_key;

  // CHAINING STREAMS
  wire                                                  pea_flt_anchor_valid;
  wire                                                  flt_pea_anchor_ready;
  wire [                                HSL_ARES_W-1:0] pea_flt_anchor;
  wire                                                  pea_flt_chain_valid;
  wire                                                  flt_pea_chain_ready;
  wire [                               HSL_CHAIN_W-1:0] pea_flt_chain;
  wire                                                  pea_flt_lc_last;
  wire                                                  flt_pea_gc_valid;
  wire                                                  pea_flt_gc_ready;
  wire [                                 HSL_GCI_W-1:0] flt_pea_gc;
  wire                                                  pea_flt_gcr_valid;
  wire                                                  flt_pea_gcr_ready;
  wire [                                 HSL_GCR_W-1:0] pea_flt_gcr;
  wire                                                  pea_flt_ed_valid;
  wire                                                  flt_pea_ed_ready;
  wire [                                 HSL_EDR_W-1:0] pea_flt_ed;

  // PATH FINDER STREAMS
  wire [                           HSL_CHAIN_CNT_W-1:0] flt_gpf_chain_count;
  wire                                                  flt_gpf_chain_closed;
  wire                                                  flt_gpf_overflow;
  wire                                                  gpf_flt_pair_valid;
  wire                                                  flt_gpf_pair_ready;
  wire [                                HSL_PAIR_W-1:0] gpf_flt_pair;
  wire                                                  gpf_flt_overflow;

  // SCRATCHPAD
  wire [                                      ROWS-1:0] pea_spad_req;
  wire [                                      ROWS-1:0] pea_spad_we;
  wire [                     HSL_SPAD_REGIONS*ROWS-1:0] pea_spad_en;
  wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_ADDR_W*ROWS-1:0] pea_spad_addr;
  wire [     HSL_SPAD_REGIONS*HSL_SPAD_WORD_W*ROWS-1:0] pea_spad_wdata;
  wire [                                      ROWS-1:0] spad_pea_gnt;
  wire [                                      ROWS-1:0] spad_pea_rvalid;
  wire [     HSL_SPAD_REGIONS*HSL_SPAD_WORD_W*ROWS-1:0] spad_pea_rdata;
  wire [                                      ROWS-1:0] pea_spad_alloc_valid;
  wire [                                      ROWS-1:0] pea_spad_alloc_first;
  wire [                                    8*ROWS-1:0] pea_spad_alloc_words;
  wire [                                      ROWS-1:0] spad_pea_alloc_ready;
  wire [                                      ROWS-1:0] spad_pea_overflow;
  wire [                 HSL_SPAD_WORD_ADDR_W*ROWS-1:0] spad_pea_alloc_base;
  wire [                                   WALKERS-1:0] tbk_spad_req;
  wire [                      WALKERS*HSL_ROW_ID_W-1:0] tbk_spad_row;
  wire [                                 WALKERS*3-1:0] tbk_spad_region;
  wire [              WALKERS*HSL_SPAD_WORD_ADDR_W-1:0] tbk_spad_addr;
  wire [                                   WALKERS-1:0] spad_tbk_rvalid;
  wire [                   WALKERS*HSL_SPAD_WORD_W-1:0] spad_tbk_rdata;
  wire [                                   WALKERS-1:0] tbk_spad_free_valid;
  wire [                      WALKERS*HSL_ROW_ID_W-1:0] tbk_spad_free_row;
  wire [                   WALKERS*HSL_SPAD_FREE_W-1:0] tbk_spad_free_words;

  // TRACEBACK STREAMS
  wire [                                      ROWS-1:0] pea_tbk_end_valid;
  wire [                                      ROWS-1:0] tbk_pea_end_ready;
  wire [                           HSL_AEND_W*ROWS-1:0] pea_tbk_end;
  wire                                                  tbk_flt_run_valid;
  wire                                                  flt_tbk_run_ready;
  wire [                              2*HSL_CRUN_W-1:0] tbk_flt_run;
  wire                                                  tbk_flt_pen_valid;
  wire                                                  flt_tbk_pen_ready;
  wire [                                HSL_IPEN_W-1:0] tbk_flt_pen;

  // PERFORMANCE EVENTS
  wire [                             HSL_PRF_IDX_W-1:0] cmd_prf_index;
  wire [                                          63:0] prf_cmd_value;
  wire                                                  cmd_prf_clear;
  wire                                                  cmd_prf_freeze;
  wire                                                  cmd_prf_job_done;
  wire                                                  cmd_prf_cq_full;
  wire                                                  dma_prf_rd_beat;
  wire [                               HSL_CLASS_W-1:0] dma_prf_rd_class;
  wire                                                  dma_prf_wr_beat;
  wire [                               HSL_CLASS_W-1:0] dma_prf_wr_class;
  wire                                                  glb_prf_conflict;
  wire [                                      ROWS-1:0] pea_prf_row_busy;
  wire                                                  pea_prf_lc_anchor;
  wire [                                HSL_MODE_W-1:0] pea_prf_mode;
  wire [                                           8:0] gpf_prf_heap_occ;
  wire                                                  gpf_prf_heap_full;
  wire [                                           5:0] seq_prf_stall;
  wire                                                  seq_prf_issue;
  wire [                                HSL_MODE_W-1:0] seq_prf_issue_mode;
  wire                                                  seq_prf_tile_done;
  wire                                                  spad_prf_ring_wait;

  // COMMAND, REGISTERS AND RINGS
  hsl_cmd #(
      .ROWS     (ROWS),
      .GLB_ROW_W(GLB_ROW_W)
  ) u_cmd (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .irq                   (irq),
      .cmd_dma_rd_req_valid  (dma_rd_req_valid[HSL_DMA_RD_CMD]),
      .dma_cmd_rd_req_ready  (dma_rd_req_ready[HSL_DMA_RD_CMD]),
      .cmd_dma_rd_req        (dma_rd_req[HSL_DMA_RD_CMD*HSL_DREQ_W+:HSL_DREQ_W]),
      .dma_cmd_rd_valid      (dma_rd_valid[HSL_DMA_RD_CMD]),
      .cmd_dma_rd_ready      (dma_rd_ready[HSL_DMA_RD_CMD]),
      .dma_rd_data           (dma_rd_data),
      .dma_rd_resp           (dma_rd_resp),
      .dma_rd_last           (dma_rd_last),
      .cmd_dma_wr_req_valid  (dma_wr_req_valid[HSL_DMA_WR_CMD]),
      .dma_cmd_wr_req_ready  (dma_wr_req_ready[HSL_DMA_WR_CMD]),
      .cmd_dma_wr_req        (dma_wr_req[HSL_DMA_WR_CMD*HSL_DREQ_W+:HSL_DREQ_W]),
      .cmd_dma_wr_data       (dma_wr_inline_data),
      .dma_cmd_wr_done_valid (dma_wr_done_valid[HSL_DMA_WR_CMD]),
      .cmd_dma_wr_done_ready (dma_wr_done_ready[HSL_DMA_WR_CMD]),
      .dma_wr_done           (dma_wr_done),
      .cmd_job_ctx           (cmd_job_ctx),
      .cmd_job_live          (cmd_job_live),
      .cmd_seq_job_valid     (cmd_seq_job_valid),
      .seq_cmd_job_ready     (seq_cmd_job_ready),
      .cmd_seq_job_slot      (cmd_seq_job_slot),
      .cmd_seq_abort         (cmd_seq_abort),
      .cmd_dma_rd_kill       (cmd_dma_rd_kill),
      .seq_cmd_tile_valid    (seq_cmd_tile_valid),
      .cmd_seq_tile_ready    (cmd_seq_tile_ready),
      .seq_cmd_tile          (seq_cmd_tile),
      .seq_cmd_job_valid     (seq_cmd_job_valid),
      .cmd_seq_job_done_ready(cmd_seq_job_done_ready),
      .seq_cmd_job           (seq_cmd_job),
      .cmd_prf_index         (cmd_prf_index),
      .prf_cmd_value         (prf_cmd_value),
      .cmd_prf_clear         (cmd_prf_clear),
      .cmd_prf_freeze        (cmd_prf_freeze),
      .cmd_prf_job_done      (cmd_prf_job_done),
      .cmd_prf_cq_full       (cmd_prf_cq_full)
  );

  // MEMORY PORT
  hsl_dma #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .rd_req_valid    (dma_rd_req_valid),
      .rd_req_ready    (dma_rd_req_ready),
      .rd_req          (dma_rd_req),
      .rd_valid        (dma_rd_valid),
      .rd_ready        (dma_rd_ready),
      .rd_data         (dma_rd_data),
      .rd_resp         (dma_rd_resp),
      .rd_last         (dma_rd_last),
      .rd_tag          (dma_rd_tag),
      .rd_done_valid   (dma_rd_done_valid),
      .rd_done_ready   (dma_rd_done_ready),
      .rd_done         (dma_rd_done),
      .rd_kill         (cmd_dma_rd_kill),
      .wr_req_valid    (dma_wr_req_valid),
      .wr_req_ready    (dma_wr_req_ready),
      .wr_req          (dma_wr_req),
      .wr_inline_data  (dma_wr_inline_data),
      .wr_done_valid   (dma_wr_done_valid),
      .wr_done_ready   (dma_wr_done_ready),
      .wr_done         (dma_wr_done),
      .glb_fill_req    (glb_req[HSL_GLB_PORT_DMA_FILL]),
      .glb_fill_we     (glb_we[HSL_GLB_PORT_DMA_FILL]),
      .glb_fill_addr   (glb_addr[HSL_GLB_PORT_DMA_FILL*GA+:GA]),
      .glb_fill_wdata  (glb_wdata[HSL_GLB_PORT_DMA_FILL*GD+:GD]),
      .glb_fill_gnt    (glb_gnt[HSL_GLB_PORT_DMA_FILL]),
      .glb_src_req     (glb_req[HSL_GLB_PORT_DMA_SRC]),
      .glb_src_we      (glb_we[HSL_GLB_PORT_DMA_SRC]),
      .glb_src_addr    (glb_addr[HSL_GLB_PORT_DMA_SRC*GA+:GA]),
      .glb_src_wdata   (glb_wdata[HSL_GLB_PORT_DMA_SRC*GD+:GD]),
      .glb_src_gnt     (glb_gnt[HSL_GLB_PORT_DMA_SRC]),
      .glb_src_rvalid  (glb_rvalid[HSL_GLB_PORT_DMA_SRC]),
      .glb_src_rdata   (glb_rdata[HSL_GLB_PORT_DMA_SRC*GD+:GD]),
      .dma_prf_rd_beat (dma_prf_rd_beat),
      .dma_prf_rd_class(dma_prf_rd_class),
      .dma_prf_wr_beat (dma_prf_wr_beat),
      .dma_prf_wr_class(dma_prf_wr_class)
  );

  // GLOBAL BUFFER
  assign glb_port_we[HSL_GLB_WE_POS_GPF] = glb_we[HSL_GLB_PORT_GPF];
  assign glb_port_we[HSL_GLB_WE_POS_TBK_FLT] = glb_we[HSL_GLB_PORT_TBK_FLT];
  assign glb_port_wdata[HSL_GLB_WR_POS_DMA_FILL*GD+:GD] = glb_wdata[HSL_GLB_PORT_DMA_FILL*GD+:GD];
  assign glb_port_wdata[HSL_GLB_WR_POS_GPF*GD+:GD] = glb_wdata[HSL_GLB_PORT_GPF*GD+:GD];
  assign glb_port_wdata[HSL_GLB_WR_POS_TBK_FLT*GD+:GD] = glb_wdata[HSL_GLB_PORT_TBK_FLT*GD+:GD];

  assign glb_rvalid[HSL_GLB_PORT_DMA_FILL] = 1'b0;
  assign glb_rdata[HSL_GLB_PORT_DMA_FILL*GD+:GD] = {GD{1'b0}};
  assign glb_rvalid[HSL_GLB_PORT_DMA_SRC] = glb_port_rvalid[HSL_GLB_RD_POS_DMA_SRC];
  assign glb_rdata[HSL_GLB_PORT_DMA_SRC*GD+:GD] = glb_port_rdata[HSL_GLB_RD_POS_DMA_SRC*GD+:GD];
  assign glb_rvalid[HSL_GLB_PORT_PEA] = glb_port_rvalid[HSL_GLB_RD_POS_PEA];
  assign glb_rdata[HSL_GLB_PORT_PEA*GD+:GD] = glb_port_rdata[HSL_GLB_RD_POS_PEA*GD+:GD];
  assign glb_rvalid[HSL_GLB_PORT_GPF] = glb_port_rvalid[HSL_GLB_RD_POS_GPF];
  assign glb_rdata[HSL_GLB_PORT_GPF*GD+:GD] = glb_port_rdata[HSL_GLB_RD_POS_GPF*GD+:GD];
  assign glb_rvalid[HSL_GLB_PORT_FEED_QUERY] = glb_port_rvalid[HSL_GLB_RD_POS_FEED_QUERY];
  assign glb_rdata[HSL_GLB_PORT_FEED_QUERY*GD+:GD] =
      glb_port_rdata[HSL_GLB_RD_POS_FEED_QUERY*GD+:GD];
  assign glb_rvalid[HSL_GLB_PORT_FEED_PATH] = glb_port_rvalid[HSL_GLB_RD_POS_FEED_PATH];
  assign glb_rdata[HSL_GLB_PORT_FEED_PATH*GD+:GD] = glb_port_rdata[HSL_GLB_RD_POS_FEED_PATH*GD+:GD];
  assign glb_rvalid[HSL_GLB_PORT_TBK_FLT] = glb_port_rvalid[HSL_GLB_RD_POS_TBK_FLT];
  assign glb_rdata[HSL_GLB_PORT_TBK_FLT*GD+:GD] = glb_port_rdata[HSL_GLB_RD_POS_TBK_FLT*GD+:GD];

  hsl_glb #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_glb (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .req             (glb_req),
      .we              (glb_port_we),
      .addr            (glb_addr),
      .wdata           (glb_port_wdata),
      .gnt             (glb_gnt),
      .rvalid          (glb_port_rvalid),
      .rdata           (glb_port_rdata),
      .glb_prf_conflict(glb_prf_conflict)
  );

  // TILE SEQUENCER
  hsl_seq #(
      .ROWS     (ROWS),
      .GLB_ROW_W(GLB_ROW_W)
  ) u_seq (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .cmd_job_ctx           (cmd_job_ctx),
      .cmd_job_live          (cmd_job_live),
      .cmd_seq_job_valid     (cmd_seq_job_valid),
      .seq_cmd_job_ready     (seq_cmd_job_ready),
      .cmd_seq_job_slot      (cmd_seq_job_slot),
      .cmd_seq_abort         (cmd_seq_abort),
      .seq_cmd_tile_valid    (seq_cmd_tile_valid),
      .cmd_seq_tile_ready    (cmd_seq_tile_ready),
      .seq_cmd_tile          (seq_cmd_tile),
      .seq_cmd_job_valid     (seq_cmd_job_valid),
      .cmd_seq_job_done_ready(cmd_seq_job_done_ready),
      .seq_cmd_job           (seq_cmd_job),
      .seq_dma_td_req_valid  (dma_rd_req_valid[HSL_DMA_RD_TILE_DESC]),
      .dma_seq_td_req_ready  (dma_rd_req_ready[HSL_DMA_RD_TILE_DESC]),
      .seq_dma_td_req        (dma_rd_req[HSL_DMA_RD_TILE_DESC*HSL_DREQ_W+:HSL_DREQ_W]),
      .dma_seq_td_valid      (dma_rd_valid[HSL_DMA_RD_TILE_DESC]),
      .seq_dma_td_ready      (dma_rd_ready[HSL_DMA_RD_TILE_DESC]),
      .dma_rd_data           (dma_rd_data),
      .dma_rd_resp           (dma_rd_resp),
      .dma_rd_last           (dma_rd_last),
      .dma_rd_tag            (dma_rd_tag),
      .seq_dma_load_req_valid(dma_rd_req_valid[HSL_DMA_RD_LOAD]),
      .dma_seq_load_req_ready(dma_rd_req_ready[HSL_DMA_RD_LOAD]),
      .seq_dma_load_req      (dma_rd_req[HSL_DMA_RD_LOAD*HSL_DREQ_W+:HSL_DREQ_W]),
      .seq_dma_pf_req_valid  (dma_rd_req_valid[HSL_DMA_RD_PREFETCH]),
      .dma_seq_pf_req_ready  (dma_rd_req_ready[HSL_DMA_RD_PREFETCH]),
      .seq_dma_pf_req        (dma_rd_req[HSL_DMA_RD_PREFETCH*HSL_DREQ_W+:HSL_DREQ_W]),
      .dma_seq_done_valid    (dma_rd_done_valid),
      .seq_dma_done_ready    (dma_rd_done_ready),
      .dma_rd_done           (dma_rd_done),
      .glb_fill_valid        (glb_fill_valid),
      .glb_fill_addr         (glb_addr[HSL_GLB_PORT_DMA_FILL*GA+:GA]),
      .glb_fill_magic        (glb_wdata[HSL_GLB_PORT_DMA_FILL*GD+HSL_BH_MAGIC_LSB+:HSL_BH_FIELD_W]),
      .glb_query_req         (glb_req[HSL_GLB_PORT_FEED_QUERY]),
      .glb_query_we          (glb_we[HSL_GLB_PORT_FEED_QUERY]),
      .glb_query_addr        (glb_addr[HSL_GLB_PORT_FEED_QUERY*GA+:GA]),
      .glb_query_wdata       (glb_wdata[HSL_GLB_PORT_FEED_QUERY*GD+:GD]),
      .glb_query_gnt         (glb_gnt[HSL_GLB_PORT_FEED_QUERY]),
      .glb_query_rvalid      (glb_rvalid[HSL_GLB_PORT_FEED_QUERY]),
      .glb_query_rdata       (glb_rdata[HSL_GLB_PORT_FEED_QUERY*GD+:GD]),
      .glb_path_req          (glb_req[HSL_GLB_PORT_FEED_PATH]),
      .glb_path_we           (glb_we[HSL_GLB_PORT_FEED_PATH]),
      .glb_path_addr         (glb_addr[HSL_GLB_PORT_FEED_PATH*GA+:GA]),
      .glb_path_wdata        (glb_wdata[HSL_GLB_PORT_FEED_PATH*GD+:GD]),
      .glb_path_gnt          (glb_gnt[HSL_GLB_PORT_FEED_PATH]),
      .glb_path_rvalid       (glb_rvalid[HSL_GLB_PORT_FEED_PATH]),
      .glb_path_rdata        (glb_rdata[HSL_GLB_PORT_FEED_PATH*GD+:GD]),
      .seq_xcmd              (seq_xcmd),
      .seq_pea_cmd_valid     (seq_pea_cmd_valid),
      .pea_seq_cmd_ready     (pea_seq_cmd_ready),
      .pea_seq_done_valid    (pea_seq_done_valid),
      .seq_pea_done_ready    (seq_pea_done_ready),
      .pea_seq_done_op       (pea_seq_done_op),
      .seq_pea_mode          (seq_pea_mode),
      .seq_gpf_cmd_valid     (seq_gpf_cmd_valid),
      .gpf_seq_cmd_ready     (gpf_seq_cmd_ready),
      .gpf_seq_done_valid    (gpf_seq_done_valid),
      .seq_gpf_done_ready    (seq_gpf_done_ready),
      .seq_gpf_swap          (seq_gpf_swap),
      .seq_flt_cmd_valid     (seq_flt_cmd_valid),
      .flt_seq_cmd_ready     (flt_seq_cmd_ready),
      .flt_seq_done_valid    (flt_seq_done_valid),
      .seq_flt_done_ready    (seq_flt_done_ready),
      .flt_seq_done_op       (flt_seq_done_op),
      .seq_tbk_cmd_valid     (seq_tbk_cmd_valid),
      .tbk_seq_cmd_ready     (tbk_seq_cmd_ready),
      .tbk_seq_done_valid    (tbk_seq_done_valid),
      .seq_tbk_done_ready    (seq_tbk_done_ready),
      .flt_seq_item_valid    (flt_seq_item_valid),
      .seq_flt_item_ready    (seq_flt_item_ready),
      .flt_seq_item          (flt_seq_item),
      .seq_pea_item_valid    (seq_pea_item_valid),
      .pea_seq_item_ready    (pea_seq_item_ready),
      .seq_pea_item          (seq_pea_item),
      .seq_pea_sbuf_we       (seq_pea_sbuf_we),
      .seq_pea_sbuf_path     (seq_pea_sbuf_path),
      .seq_pea_sbuf_slot     (seq_pea_sbuf_slot),
      .seq_pea_sbuf_addr     (seq_pea_sbuf_addr),
      .seq_pea_sbuf_data     (seq_pea_sbuf_data),
      .pea_seq_row_busy      (pea_seq_row_busy),
      .flt_seq_tile_valid    (flt_seq_tile_valid),
      .seq_flt_tile_ready    (seq_flt_tile_ready),
      .flt_seq_tile          (flt_seq_tile),
      .seq_prf_stall         (seq_prf_stall),
      .seq_prf_issue         (seq_prf_issue),
      .seq_prf_issue_mode    (seq_prf_issue_mode),
      .seq_prf_tile_done     (seq_prf_tile_done)
  );

  // RANGE MAXIMUM QUERY
  hsl_rmq #(
      .WINDOW(WINDOW)
  ) u_rmq (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .clear    (pea_rmq_clear),
      .upd_valid(pea_rmq_upd_valid),
      .upd_index(pea_rmq_upd_index),
      .upd_key  (pea_rmq_upd_key),
      .qry_valid(pea_rmq_qry_valid),
      .qry_index(pea_rmq_qry_index),
      .qry_first(pea_rmq_qry_first),
      .res_valid(rmq_pea_res_valid),
      .res_found(rmq_pea_res_found),
      .res_key  (rmq_pea_res_key)
  );

  // PE ARRAY
  hsl_pea #(
      .ROWS(ROWS)
  ) u_pea (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cmd_job_ctx         (cmd_job_ctx),
      .seq_xcmd            (seq_xcmd),
      .seq_pea_cmd_valid   (seq_pea_cmd_valid),
      .pea_seq_cmd_ready   (pea_seq_cmd_ready),
      .pea_seq_done_valid  (pea_seq_done_valid),
      .seq_pea_done_ready  (seq_pea_done_ready),
      .pea_seq_done_op     (pea_seq_done_op),
      .seq_pea_mode        (seq_pea_mode),
      .seq_pea_item_valid  (seq_pea_item_valid),
      .pea_seq_item_ready  (pea_seq_item_ready),
      .seq_pea_item        (seq_pea_item),
      .seq_pea_sbuf_we     (seq_pea_sbuf_we),
      .seq_pea_sbuf_path   (seq_pea_sbuf_path),
      .seq_pea_sbuf_slot   (seq_pea_sbuf_slot),
      .seq_pea_sbuf_addr   (seq_pea_sbuf_addr),
      .seq_pea_sbuf_data   (seq_pea_sbuf_data),
      .pea_seq_row_busy    (pea_seq_row_busy),
      .glb_req             (pea_glb_req),
      .glb_we              (pea_glb_we),
      .glb_addr            (pea_glb_addr),
      .glb_wdata           (glb_wdata[HSL_GLB_PORT_PEA*GD+:GD]),
      .glb_gnt             (pea_glb_gnt),
      .glb_rvalid          (pea_glb_rvalid),
      .glb_rdata           (glb_rdata[HSL_GLB_PORT_PEA*GD+:GD]),
      .pea_rmq_clear       (pea_rmq_clear),
      .pea_rmq_upd_valid   (pea_rmq_upd_valid),
      .pea_rmq_upd_index   (pea_rmq_upd_index),
      .pea_rmq_upd_key     (pea_rmq_upd_key),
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
      .pea_flt_ed_valid    (pea_flt_ed_valid),
      .flt_pea_ed_ready    (flt_pea_ed_ready),
      .pea_flt_ed          (pea_flt_ed),
      .pea_spad_req        (pea_spad_req),
      .pea_spad_we         (pea_spad_we),
      .pea_spad_en         (pea_spad_en),
      .pea_spad_addr       (pea_spad_addr),
      .pea_spad_wdata      (pea_spad_wdata),
      .spad_pea_gnt        (spad_pea_gnt),
      .spad_pea_rvalid     (spad_pea_rvalid),
      .spad_pea_rdata      (spad_pea_rdata),
      .pea_spad_alloc_valid(pea_spad_alloc_valid),
      .pea_spad_alloc_first(pea_spad_alloc_first),
      .pea_spad_alloc_words(pea_spad_alloc_words),
      .spad_pea_alloc_ready(spad_pea_alloc_ready),
      .spad_pea_overflow   (spad_pea_overflow),
      .spad_pea_alloc_base (spad_pea_alloc_base),
      .pea_tbk_end_valid   (pea_tbk_end_valid),
      .tbk_pea_end_ready   (tbk_pea_end_ready),
      .pea_tbk_end         (pea_tbk_end),
      .pea_prf_row_busy    (pea_prf_row_busy),
      .pea_prf_lc_anchor   (pea_prf_lc_anchor),
      .pea_prf_mode        (pea_prf_mode)
  );

  // WAVEFRONT SCRATCHPAD
  hsl_spad #(
      .ROWS   (ROWS),
      .WALKERS(WALKERS)
  ) u_spad (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .pea_spad_req        (pea_spad_req),
      .pea_spad_we         (pea_spad_we),
      .pea_spad_en         (pea_spad_en),
      .pea_spad_addr       (pea_spad_addr),
      .pea_spad_wdata      (pea_spad_wdata),
      .spad_pea_gnt        (spad_pea_gnt),
      .spad_pea_rvalid     (spad_pea_rvalid),
      .spad_pea_rdata      (spad_pea_rdata),
      .pea_spad_alloc_valid(pea_spad_alloc_valid),
      .pea_spad_alloc_first(pea_spad_alloc_first),
      .pea_spad_alloc_words(pea_spad_alloc_words),
      .spad_pea_alloc_ready(spad_pea_alloc_ready),
      .spad_pea_overflow   (spad_pea_overflow),
      .spad_pea_alloc_base (spad_pea_alloc_base),
      .tbk_spad_req        (tbk_spad_req),
      .tbk_spad_row        (tbk_spad_row),
      .tbk_spad_region     (tbk_spad_region),
      .tbk_spad_addr       (tbk_spad_addr),
      .spad_tbk_rvalid     (spad_tbk_rvalid),
      .spad_tbk_rdata      (spad_tbk_rdata),
      .tbk_spad_free_valid (tbk_spad_free_valid),
      .tbk_spad_free_row   (tbk_spad_free_row),
      .tbk_spad_free_words (tbk_spad_free_words),
      .spad_prf_ring_wait  (spad_prf_ring_wait)
  );

  // GRAPH PATH FINDER
  hsl_gpf #(
      .ROWS(ROWS)
  ) u_gpf (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cmd_job_ctx        (cmd_job_ctx),
      .seq_xcmd           (seq_xcmd),
      .seq_gpf_cmd_valid  (seq_gpf_cmd_valid),
      .gpf_seq_cmd_ready  (gpf_seq_cmd_ready),
      .gpf_seq_done_valid (gpf_seq_done_valid),
      .seq_gpf_done_ready (seq_gpf_done_ready),
      .seq_gpf_swap       (seq_gpf_swap),
      .glb_req            (glb_req[HSL_GLB_PORT_GPF]),
      .glb_we             (glb_we[HSL_GLB_PORT_GPF]),
      .glb_addr           (glb_addr[HSL_GLB_PORT_GPF*GA+:GA]),
      .glb_wdata          (glb_wdata[HSL_GLB_PORT_GPF*GD+:GD]),
      .glb_gnt            (glb_gnt[HSL_GLB_PORT_GPF]),
      .glb_rvalid         (glb_rvalid[HSL_GLB_PORT_GPF]),
      .glb_rdata          (glb_rdata[HSL_GLB_PORT_GPF*GD+:GD]),
      .flt_gpf_chain_count (flt_gpf_chain_count),
      .flt_gpf_chain_closed(flt_gpf_chain_closed),
      .flt_gpf_overflow    (flt_gpf_overflow),
      .gpf_flt_pair_valid (gpf_flt_pair_valid),
      .flt_gpf_pair_ready (flt_gpf_pair_ready),
      .gpf_flt_pair       (gpf_flt_pair),
      .gpf_flt_overflow   (gpf_flt_overflow),
      .gpf_prf_heap_occ   (gpf_prf_heap_occ),
      .gpf_prf_heap_full  (gpf_prf_heap_full)
  );

  // TRACEBACK
  hsl_tbk #(
      .ROWS   (ROWS),
      .WALKERS(WALKERS)
  ) u_tbk (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cmd_job_ctx        (cmd_job_ctx),
      .seq_xcmd           (seq_xcmd),
      .seq_tbk_cmd_valid  (seq_tbk_cmd_valid),
      .tbk_seq_cmd_ready  (tbk_seq_cmd_ready),
      .tbk_seq_done_valid (tbk_seq_done_valid),
      .seq_tbk_done_ready (seq_tbk_done_ready),
      .pea_tbk_end_valid  (pea_tbk_end_valid),
      .tbk_pea_end_ready  (tbk_pea_end_ready),
      .pea_tbk_end        (pea_tbk_end),
      .pea_tbk_row_busy   (pea_seq_row_busy),
      .tbk_spad_req       (tbk_spad_req),
      .tbk_spad_row       (tbk_spad_row),
      .tbk_spad_region    (tbk_spad_region),
      .tbk_spad_addr      (tbk_spad_addr),
      .spad_tbk_rvalid    (spad_tbk_rvalid),
      .spad_tbk_rdata     (spad_tbk_rdata),
      .tbk_spad_free_valid(tbk_spad_free_valid),
      .tbk_spad_free_row  (tbk_spad_free_row),
      .tbk_spad_free_words(tbk_spad_free_words),
      .tbk_flt_run_valid  (tbk_flt_run_valid),
      .flt_tbk_run_ready  (flt_tbk_run_ready),
      .tbk_flt_run        (tbk_flt_run),
      .tbk_flt_pen_valid  (tbk_flt_pen_valid),
      .flt_tbk_pen_ready  (flt_tbk_pen_ready),
      .tbk_flt_pen        (tbk_flt_pen)
  );

  // FILTER AND RECORD ASSEMBLY
  hsl_flt #(
      .ROWS     (ROWS),
      .GLB_ROW_W(GLB_ROW_W)
  ) u_flt (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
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
      .gpf_flt_overflow     (gpf_flt_overflow),
      .tbk_flt_run_valid    (tbk_flt_run_valid),
      .flt_tbk_run_ready    (flt_tbk_run_ready),
      .tbk_flt_run          (tbk_flt_run),
      .tbk_flt_pen_valid    (tbk_flt_pen_valid),
      .flt_tbk_pen_ready    (flt_tbk_pen_ready),
      .tbk_flt_pen          (tbk_flt_pen),
      .glb_req              (glb_req[HSL_GLB_PORT_TBK_FLT]),
      .glb_we               (glb_we[HSL_GLB_PORT_TBK_FLT]),
      .glb_addr             (glb_addr[HSL_GLB_PORT_TBK_FLT*GA+:GA]),
      .glb_wdata            (glb_wdata[HSL_GLB_PORT_TBK_FLT*GD+:GD]),
      .glb_gnt              (glb_gnt[HSL_GLB_PORT_TBK_FLT]),
      .glb_rvalid           (glb_rvalid[HSL_GLB_PORT_TBK_FLT]),
      .glb_rdata            (glb_rdata[HSL_GLB_PORT_TBK_FLT*GD+:GD]),
      .glb_edit_req         (flt_glb_edit_req),
      .glb_edit_addr        (flt_glb_edit_addr),
      .glb_edit_gnt         (flt_glb_edit_gnt),
      .glb_edit_rvalid      (glb_rvalid[HSL_GLB_PORT_PEA]),
      .glb_edit_rdata       (glb_rdata[HSL_GLB_PORT_PEA*GD+:GD]),
      .glb_edit_own         (flt_glb_edit_own),
      .flt_dma_wr_req_valid (dma_wr_req_valid[HSL_DMA_WR_RECORD]),
      .dma_flt_wr_req_ready (dma_wr_req_ready[HSL_DMA_WR_RECORD]),
      .flt_dma_wr_req       (dma_wr_req[HSL_DMA_WR_RECORD*HSL_DREQ_W+:HSL_DREQ_W]),
      .dma_flt_wr_done_valid(dma_wr_done_valid[HSL_DMA_WR_RECORD]),
      .flt_dma_wr_done_ready(dma_wr_done_ready[HSL_DMA_WR_RECORD]),
      .dma_wr_done          (dma_wr_done)
  );

  // PERFORMANCE COUNTERS
  hsl_prf #(
      .ROWS(ROWS)
  ) u_prf (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cmd_prf_index     (cmd_prf_index),
      .prf_cmd_value     (prf_cmd_value),
      .cmd_prf_clear     (cmd_prf_clear),
      .cmd_prf_freeze    (cmd_prf_freeze),
      .cmd_prf_job_done  (cmd_prf_job_done),
      .cmd_prf_cq_full   (cmd_prf_cq_full),
      .dma_prf_rd_beat   (dma_prf_rd_beat),
      .dma_prf_rd_class  (dma_prf_rd_class),
      .dma_prf_wr_beat   (dma_prf_wr_beat),
      .dma_prf_wr_class  (dma_prf_wr_class),
      .glb_prf_conflict  (glb_prf_conflict),
      .pea_prf_row_busy  (pea_prf_row_busy),
      .pea_prf_lc_anchor (pea_prf_lc_anchor),
      .pea_prf_mode      (pea_prf_mode),
      .gpf_prf_heap_occ  (gpf_prf_heap_occ),
      .gpf_prf_heap_full (gpf_prf_heap_full),
      .spad_prf_ring_wait(spad_prf_ring_wait),
      .seq_prf_stall     (seq_prf_stall),
      .seq_prf_issue     (seq_prf_issue),
      .seq_prf_issue_mode(seq_prf_issue_mode),
      .seq_prf_tile_done (seq_prf_tile_done)
  );

endmodule

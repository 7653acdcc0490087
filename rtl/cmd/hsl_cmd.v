// Command unit: registers, submission and completion rings and job slots.
module hsl_cmd #(
    parameter integer ROWS      = 16,
    parameter integer GLB_ROW_W = 10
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
    irq,
    cmd_dma_rd_req_valid,
    dma_cmd_rd_req_ready,
    cmd_dma_rd_req,
    dma_cmd_rd_valid,
    cmd_dma_rd_ready,
    dma_rd_data,
    dma_rd_resp,
    dma_rd_last,
    cmd_dma_wr_req_valid,
    dma_cmd_wr_req_ready,
    cmd_dma_wr_req,
    cmd_dma_wr_data,
    dma_cmd_wr_done_valid,
    cmd_dma_wr_done_ready,
    dma_wr_done,
    cmd_job_ctx,
    cmd_job_live,
    cmd_seq_job_valid,
    seq_cmd_job_ready,
    cmd_seq_job_slot,
    cmd_seq_abort,
    cmd_dma_rd_kill,
    seq_cmd_tile_valid,
    cmd_seq_tile_ready,
    seq_cmd_tile,
    seq_cmd_job_valid,
    cmd_seq_job_done_ready,
    seq_cmd_job,
    cmd_prf_index,
    prf_cmd_value,
    cmd_prf_clear,
    cmd_prf_freeze,
    cmd_prf_job_done,
    cmd_prf_cq_full
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [HSL_AXIL_ADDR_W-1:0] s_axil_awaddr;
  // Protection bits are ignored on the register port.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_AXI_PROT_W-1:0] s_axil_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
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
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_AXI_PROT_W-1:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [HSL_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [HSL_AXI_RESP_W-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;
  output wire cmd_dma_rd_req_valid;
  input wire dma_cmd_rd_req_ready;
  output wire [HSL_DREQ_W-1:0] cmd_dma_rd_req;
  input wire dma_cmd_rd_valid;
  output wire cmd_dma_rd_ready;
  input wire [HSL_DATA_W-1:0] dma_rd_data;
  input wire [HSL_AXI_RESP_W-1:0] dma_rd_resp;
  input wire dma_rd_last;
  output wire cmd_dma_wr_req_valid;
  input wire dma_cmd_wr_req_ready;
  output wire [HSL_DREQ_W-1:0] cmd_dma_wr_req;
  output wire [HSL_DATA_W-1:0] cmd_dma_wr_data;
  input wire dma_cmd_wr_done_valid;
  output wire cmd_dma_wr_done_ready;
  input wire [HSL_DDONE_W-1:0] dma_wr_done;
  output wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;
  output wire [HSL_NUM_SLOTS-1:0] cmd_job_live;
  output wire cmd_seq_job_valid;
  input wire seq_cmd_job_ready;
  output wire [HSL_SLOT_W-1:0] cmd_seq_job_slot;
  output wire [HSL_NUM_SLOTS-1:0] cmd_seq_abort;
  output wire [HSL_NUM_SLOTS-1:0] cmd_dma_rd_kill;
  input wire seq_cmd_tile_valid;
  output wire cmd_seq_tile_ready;
  input wire [HSL_TRES_W-1:0] seq_cmd_tile;
  input wire seq_cmd_job_valid;
  output wire cmd_seq_job_done_ready;
  input wire [HSL_JRES_W-1:0] seq_cmd_job;
  output wire [HSL_PRF_IDX_W-1:0] cmd_prf_index;
  input wire [HSL_PRF_VALUE_W-1:0] prf_cmd_value;
  output wire cmd_prf_clear;
  output wire cmd_prf_freeze;
  output wire cmd_prf_job_done;
  output wire cmd_prf_cq_full;

  // INTERNAL WIRES
  wire         ctrl_enable;
  wire [ 39:6] sq_base;
  wire [ 11:0] sq_mask;
  wire [ 11:0] sq_tail;
  wire [ 11:0] sq_head;
  wire [ 39:5] cq_base;
  wire [ 11:0] cq_mask;
  wire [ 11:0] cq_head;
  wire [ 11:0] cq_tail;
  wire         cq_full;
  wire         abort_valid;
  wire [ 11:0] abort_index;
  wire         abort_write;
  wire [ 11:0] abort_write_index;
  wire         abort_pending;
  wire [ 11:0] abort_pending_index;
  wire         completion_event;
  wire         fetch_fatal;
  wire         write_fatal;
  wire         fatal;
  wire         fetch_busy;
  wire         jobs_busy;
  wire         slot_free;
  wire [  1:0] slot_alloc;
  wire         land_valid;
  wire [511:0] land_desc;
  wire [ 11:0] land_index;
  wire         land_bad;
  wire [  7:0] land_err_code;

  // REGISTER FILE
  hsl_cmd_regs #(
      .ROWS     (ROWS),
      .GLB_ROW_W(GLB_ROW_W)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .irq                (irq),
      .ctrl_enable        (ctrl_enable),
      .sq_base            (sq_base),
      .sq_mask            (sq_mask),
      .sq_tail            (sq_tail),
      .cq_base            (cq_base),
      .cq_mask            (cq_mask),
      .cq_head            (cq_head),
      .abort_valid        (abort_valid),
      .abort_index        (abort_index),
      .abort_write        (abort_write),
      .abort_write_index  (abort_write_index),
      .sq_head            (sq_head),
      .cq_tail            (cq_tail),
      .busy               (fetch_busy || jobs_busy),
      .cq_full            (cq_full),
      .abort_pending      (abort_pending),
      .abort_pending_index(abort_pending_index),
      .completion_event   (completion_event),
      .fatal_event        (fetch_fatal || write_fatal),
      .fatal_code         (fetch_fatal ? HSL_FATAL_SQ_READ : HSL_FATAL_CQ_WRITE),
      .fatal              (fatal),
      .cmd_prf_index      (cmd_prf_index),
      .prf_cmd_value      (prf_cmd_value),
      .cmd_prf_clear      (cmd_prf_clear),
      .cmd_prf_freeze     (cmd_prf_freeze)
  );

  // SUBMISSION RING
  hsl_cmd_fetch #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (ctrl_enable),
      .fatal        (fatal),
      .sq_base      (sq_base),
      .sq_mask      (sq_mask),
      .sq_tail      (sq_tail),
      .slot_free    (slot_free),
      .slot_alloc   (slot_alloc),
      .sq_head      (sq_head),
      .fetch_busy   (fetch_busy),
      .fatal_event  (fetch_fatal),
      .rd_req_valid (cmd_dma_rd_req_valid),
      .rd_req_ready (dma_cmd_rd_req_ready),
      .rd_req       (cmd_dma_rd_req),
      .rd_valid     (dma_cmd_rd_valid),
      .rd_ready     (cmd_dma_rd_ready),
      .rd_data      (dma_rd_data),
      .rd_resp      (dma_rd_resp),
      .rd_last      (dma_rd_last),
      .land_valid   (land_valid),
      .land_desc    (land_desc),
      .land_index   (land_index),
      .land_bad     (land_bad),
      .land_err_code(land_err_code)
  );

  // JOB SLOTS AND COMPLETION RING
  hsl_cmd_jobs u_jobs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .land_valid            (land_valid),
      .land_desc             (land_desc),
      .land_index            (land_index),
      .land_bad              (land_bad),
      .land_err_code         (land_err_code),
      .slot_free             (slot_free),
      .slot_alloc            (slot_alloc),
      .abort_valid           (abort_valid),
      .abort_index           (abort_index),
      .abort_write           (abort_write),
      .abort_write_index     (abort_write_index),
      .abort_pending         (abort_pending),
      .abort_pending_index   (abort_pending_index),
      .cq_base               (cq_base),
      .cq_mask               (cq_mask),
      .cq_head               (cq_head),
      .cq_tail               (cq_tail),
      .cq_full               (cq_full),
      .completion_event      (completion_event),
      .fatal_event           (write_fatal),
      .jobs_busy             (jobs_busy),
      .wr_req_valid          (cmd_dma_wr_req_valid),
      .wr_req_ready          (dma_cmd_wr_req_ready),
      .wr_req                (cmd_dma_wr_req),
      .wr_data               (cmd_dma_wr_data),
      .wr_done_valid         (dma_cmd_wr_done_valid),
      .wr_done_ready         (cmd_dma_wr_done_ready),
      .wr_done               (dma_wr_done),
      .cmd_job_ctx           (cmd_job_ctx),
      .cmd_job_live          (cmd_job_live),
      .cmd_seq_job_valid     (cmd_seq_job_valid),
      .seq_cmd_job_ready     (seq_cmd_job_ready),
      .cmd_seq_job_slot      (cmd_seq_job_slot),
      .cmd_seq_abort         (cmd_seq_abort),
      .read_kill             (cmd_dma_rd_kill),
      .seq_cmd_tile_valid    (seq_cmd_tile_valid),
      .cmd_seq_tile_ready    (cmd_seq_tile_ready),
      .seq_cmd_tile          (seq_cmd_tile),
      .seq_cmd_job_valid     (seq_cmd_job_valid),
      .cmd_seq_job_done_ready(cmd_seq_job_done_ready),
      .seq_cmd_job           (seq_cmd_job),
      .prf_job_done          (cmd_prf_job_done),
      .prf_cq_full           (cmd_prf_cq_full)
  );

endmodule

// DMA engine between the unit clients and the AXI4 memory port.
module hsl_dma #(
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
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
    rd_req_valid,
    rd_req_ready,
    rd_req,
    rd_valid,
    rd_ready,
    rd_data,
    rd_resp,
    rd_last,
    rd_tag,
    rd_done_valid,
    rd_done_ready,
    rd_done,
    rd_kill,
    wr_req_valid,
    wr_req_ready,
    wr_req,
    wr_inline_data,
    wr_done_valid,
    wr_done_ready,
    wr_done,
    glb_fill_req,
    glb_fill_we,
    glb_fill_addr,
    glb_fill_wdata,
    glb_fill_gnt,
    glb_src_req,
    glb_src_we,
    glb_src_addr,
    glb_src_wdata,
    glb_src_gnt,
    glb_src_rvalid,
    glb_src_rdata,
    dma_prf_rd_beat,
    dma_prf_rd_class,
    dma_prf_wr_beat,
    dma_prf_wr_class
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  localparam integer DATA_CLIENTS = 2;

  input wire clk;
  input wire rst_n;

  // AXI4 WRITE CHANNELS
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

  // AXI4 READ CHANNELS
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

  // READ CLIENTS
  input wire [HSL_DMA_RD_CLIENTS-1:0] rd_req_valid;
  output wire [HSL_DMA_RD_CLIENTS-1:0] rd_req_ready;
  input wire [HSL_DMA_RD_CLIENTS*HSL_DREQ_W-1:0] rd_req;
  output wire [DATA_CLIENTS-1:0] rd_valid;
  input wire [DATA_CLIENTS-1:0] rd_ready;
  output wire [HSL_DATA_W-1:0] rd_data;
  output wire [HSL_AXI_RESP_W-1:0] rd_resp;
  output wire rd_last;
  output wire [HSL_DREQ_TAG_W-1:0] rd_tag;
  output wire [HSL_DMA_RD_CLIENTS-DATA_CLIENTS-1:0] rd_done_valid;
  input wire [HSL_DMA_RD_CLIENTS-DATA_CLIENTS-1:0] rd_done_ready;
  output wire [HSL_DDONE_W-1:0] rd_done;
  input wire [HSL_NUM_SLOTS-1:0] rd_kill;

  // WRITE CLIENTS
  input wire [HSL_DMA_WR_CLIENTS-1:0] wr_req_valid;
  output wire [HSL_DMA_WR_CLIENTS-1:0] wr_req_ready;
  input wire [HSL_DMA_WR_CLIENTS*HSL_DREQ_W-1:0] wr_req;
  input wire [HSL_DATA_W-1:0] wr_inline_data;
  output wire [HSL_DMA_WR_CLIENTS-1:0] wr_done_valid;
  input wire [HSL_DMA_WR_CLIENTS-1:0] wr_done_ready;
  output wire [HSL_DDONE_W-1:0] wr_done;

  // GLOBAL BUFFER PORTS
  output wire glb_fill_req;
  output wire glb_fill_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_fill_addr;
  output wire [HSL_DATA_W-1:0] glb_fill_wdata;
  input wire glb_fill_gnt;
  output wire glb_src_req;
  output wire glb_src_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_src_addr;
  output wire [HSL_DATA_W-1:0] glb_src_wdata;
  input wire glb_src_gnt;
  input wire glb_src_rvalid;
  input wire [HSL_DATA_W-1:0] glb_src_rdata;

  // PERFORMANCE EVENTS
  output wire dma_prf_rd_beat;
  output wire [HSL_CLASS_W-1:0] dma_prf_rd_class;
  output wire dma_prf_wr_beat;
  output wire [HSL_CLASS_W-1:0] dma_prf_wr_class;

  // READ ENGINE
  hsl_dma_rd #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req(rd_req),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data(rd_data),
      .rd_resp(rd_resp),
      .rd_last(rd_last),
      .rd_tag(rd_tag),
      .rd_done_valid(rd_done_valid),
      .rd_done_ready(rd_done_ready),
      .rd_done(rd_done),
      .rd_kill(rd_kill),
      .glb_fill_req(glb_fill_req),
      .glb_fill_we(glb_fill_we),
      .glb_fill_addr(glb_fill_addr),
      .glb_fill_wdata(glb_fill_wdata),
      .glb_fill_gnt(glb_fill_gnt),
      .prf_beat(dma_prf_rd_beat),
      .prf_class(dma_prf_rd_class)
  );

  // WRITE ENGINE
  hsl_dma_wr #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req(wr_req),
      .wr_inline_data(wr_inline_data),
      .wr_done_valid(wr_done_valid),
      .wr_done_ready(wr_done_ready),
      .wr_done(wr_done),
      .glb_src_req(glb_src_req),
      .glb_src_we(glb_src_we),
      .glb_src_addr(glb_src_addr),
      .glb_src_wdata(glb_src_wdata),
      .glb_src_gnt(glb_src_gnt),
      .glb_src_rvalid(glb_src_rvalid),
      .glb_src_rdata(glb_src_rdata),
      .prf_beat(dma_prf_wr_beat),
      .prf_class(dma_prf_wr_class)
  );

endmodule

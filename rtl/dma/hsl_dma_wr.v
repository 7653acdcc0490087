// DMA write engine for the inline completion client and the buffer-sourced record client.
module hsl_dma_wr #(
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
    wr_req_valid,
    wr_req_ready,
    wr_req,
    wr_inline_data,
    wr_done_valid,
    wr_done_ready,
    wr_done,
    glb_src_req,
    glb_src_we,
    glb_src_addr,
    glb_src_wdata,
    glb_src_gnt,
    glb_src_rvalid,
    glb_src_rdata,
    prf_beat,
    prf_class
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  localparam integer CLIENTS = HSL_DMA_WR_CLIENTS;
  localparam integer BEATS_W = HSL_DREQ_BYTES_W - HSL_BEAT_SHIFT;
  localparam integer LEN_W = 3;
  localparam integer OUTST_W = 4;
  localparam integer GLB_USED_W = HSL_GLB_BANK_W + GLB_ROW_W;
  localparam [OUTST_W-1:0] OUTST_FULL = HSL_MAX_WR_OUTSTANDING[OUTST_W-1:0];
  localparam [BEATS_W-1:0] ONE_BEAT = 1;

  // Queues behind AW allocation hold at most the outstanding bursts.
  localparam integer QUEUE_DEPTH = HSL_MAX_WR_OUTSTANDING;
  localparam integer QUEUE_COUNT_W = 4;
  localparam integer INLINE_DEPTH = 2;
  localparam integer INLINE_COUNT_W = 2;
  // A source read holds its credit from its issue until its word leaves the
  // prefetch FIFO, HSL_GLB_RD_LAT + 3 cycles at best, so HSL_GLB_RD_LAT + 4
  // words keep one beat per cycle. The rest lets the reads run ahead by the
  // longest wait for a bank.
  localparam integer PREFETCH_DEPTH = HSL_GLB_RD_LAT + 4 + HSL_GLB_PORTS - 1;
  localparam integer PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam integer WAIT_W = $clog2(HSL_GLB_RD_LAT + 1);
  localparam [PREFETCH_COUNT_W:0] PREFETCH_LIMIT = PREFETCH_DEPTH[PREFETCH_COUNT_W:0];
  localparam integer DONE_DEPTH = 2;
  localparam integer DONE_COUNT_W = 2;

  // SPLITTER METADATA
  localparam integer META_JSLOT_LSB = 0;
  localparam integer META_CLASS_LSB = META_JSLOT_LSB + HSL_SLOT_W;
  localparam integer META_TAG_LSB = META_CLASS_LSB + HSL_CLASS_W;
  localparam integer META_CLIENT_BIT = META_TAG_LSB + HSL_DREQ_TAG_W;
  localparam integer META_W = META_CLIENT_BIT + 1;

  // W ORDER ENTRY
  localparam integer WORD_CLASS_LSB = 0;
  localparam integer WORD_LEN_LSB = WORD_CLASS_LSB + HSL_CLASS_W;
  localparam integer WORD_CLIENT_BIT = WORD_LEN_LSB + LEN_W;
  localparam integer WORD_W = WORD_CLIENT_BIT + 1;

  // RESPONSE ENTRY
  localparam integer RESP_ENTRY_LAST_BIT = META_CLIENT_BIT;
  localparam integer RESP_ENTRY_W = RESP_ENTRY_LAST_BIT + 1;

  // SOURCE READ ENTRY
  localparam integer SRC_GLB_LSB = 0;
  localparam integer SRC_LEN_LSB = SRC_GLB_LSB + GLB_USED_W;
  localparam integer SRC_W = SRC_LEN_LSB + LEN_W;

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

  // CLIENTS
  input wire [CLIENTS-1:0] wr_req_valid;
  output wire [CLIENTS-1:0] wr_req_ready;
  input wire [CLIENTS*HSL_DREQ_W-1:0] wr_req;
  input wire [HSL_DATA_W-1:0] wr_inline_data;
  output wire [CLIENTS-1:0] wr_done_valid;
  input wire [CLIENTS-1:0] wr_done_ready;
  output wire [HSL_DDONE_W-1:0] wr_done;

  // GLOBAL BUFFER SOURCE PORT
  output wire glb_src_req;
  output wire glb_src_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_src_addr;
  output wire [HSL_DATA_W-1:0] glb_src_wdata;
  input wire glb_src_gnt;
  input wire glb_src_rvalid;
  input wire [HSL_DATA_W-1:0] glb_src_rdata;

  // PERFORMANCE EVENT
  output wire prf_beat;
  output wire [HSL_CLASS_W-1:0] prf_class;

  // UNUSED OUTPUTS
  // The prefetch FIFO is kept from overflowing by the read credit, and a B
  // response with no burst behind it is a slave error. Both are asserted in
  // the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INLINE_COUNT_W-1:0] unused_inline_count;
  wire [QUEUE_COUNT_W-1:0] unused_order_count;
  wire [QUEUE_COUNT_W-1:0] unused_src_cmd_count;
  wire unused_prefetch_in_ready;
  wire [CLIENTS-1:0] unused_resp_out_valid;
  wire [CLIENTS*QUEUE_COUNT_W-1:0] unused_resp_count;
  wire [DONE_COUNT_W-1:0] unused_done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ENABLE AFTER RESET
  reg active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // CLIENT ARBITRATION
  // A completion request is taken only with room for its inline beat.
  wire [   CLIENTS-1:0] arb_req;
  wire [   CLIENTS-1:0] arb_grant;
  wire                  split_in_ready;
  wire                  inline_in_ready;
  wire                  req_fire;
  wire                  req_client;
  wire [HSL_DREQ_W-1:0] req_sel;
  wire [   BEATS_W-1:0] req_beats;

  assign arb_req[HSL_DMA_WR_CMD] = wr_req_valid[HSL_DMA_WR_CMD] && inline_in_ready && active_q;
  assign arb_req[HSL_DMA_WR_RECORD] = wr_req_valid[HSL_DMA_WR_RECORD] && active_q;
  assign wr_req_ready = arb_grant & {CLIENTS{split_in_ready}};
  assign req_fire = |(wr_req_valid & wr_req_ready);
  assign req_client = arb_grant[HSL_DMA_WR_RECORD];
  assign req_sel = req_client ? wr_req[HSL_DMA_WR_RECORD*HSL_DREQ_W+:HSL_DREQ_W]
                              : wr_req[HSL_DMA_WR_CMD*HSL_DREQ_W+:HSL_DREQ_W];

  // A completion write is always one beat, whatever its byte count.
  assign req_beats = req_client ? req_sel[HSL_DREQ_BYTES_LSB+HSL_BEAT_SHIFT+:BEATS_W] : ONE_BEAT;

  hsl_arb_age #(
      .N(CLIENTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .advance(req_fire),
      .grant  (arb_grant)
  );

  // INLINE DATA
  wire                  inline_out_valid;
  wire                  inline_out_ready;
  wire [HSL_DATA_W-1:0] inline_out_data;

  hsl_fifo #(
      .WIDTH  (HSL_DATA_W),
      .DEPTH  (INLINE_DEPTH),
      .COUNT_W(INLINE_COUNT_W)
  ) u_inline_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_fire && !req_client),
      .in_ready (inline_in_ready),
      .in_data  (wr_inline_data),
      .out_valid(inline_out_valid),
      .out_ready(inline_out_ready),
      .out_data (inline_out_data),
      .count    (unused_inline_count)
  );

  // SPLITTER
  wire [    HSL_ADDR_W-1:0] burst_addr;
  wire [         LEN_W-1:0] burst_len;
  wire [HSL_GLB_ADDR_W-1:0] burst_glb;
  wire                      burst_last;
  wire [        META_W-1:0] burst_meta;
  wire                      burst_valid;
  wire                      burst_ready;
  wire                      burst_client;

  hsl_dma_split #(
      .META_W(META_W)
  ) u_split (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_fire),
      .in_ready(split_in_ready),
      .in_addr(req_sel[HSL_DREQ_ADDR_LSB+:HSL_ADDR_W]),
      .in_beats(req_beats),
      .in_glb(req_sel[HSL_DREQ_GLB_LSB+:HSL_GLB_ADDR_W]),
      .in_meta({
        req_client,
        req_sel[HSL_DREQ_TAG_LSB+:HSL_DREQ_TAG_W],
        req_sel[HSL_DREQ_CLASS_LSB+:HSL_CLASS_W],
        req_sel[HSL_DREQ_SLOT_LSB+:HSL_SLOT_W]
      }),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst_addr(burst_addr),
      .burst_len(burst_len),
      .burst_glb(burst_glb),
      .burst_last(burst_last),
      .burst_meta(burst_meta)
  );

  assign burst_client = burst_meta[META_CLIENT_BIT];

  // BURST ALLOCATION
  reg  [OUTST_W-1:0] outstanding_q;
  wire               aw_in_ready;
  wire               order_in_ready;
  wire               src_cmd_in_ready;
  wire [CLIENTS-1:0] resp_in_ready;
  wire               alloc;
  wire               b_fire;

  assign burst_ready = aw_in_ready && (outstanding_q != OUTST_FULL) && order_in_ready &&
      src_cmd_in_ready && resp_in_ready[burst_client];
  assign alloc = burst_valid && burst_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= {OUTST_W{1'b0}};
    end else if (alloc && !b_fire) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (b_fire && !alloc) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // AW CHANNEL
  // The write ID is the client, so B responses of one client arrive in order.
  localparam integer AW_W = 1 + HSL_ADDR_W + LEN_W;

  wire [ AW_W-1:0] aw_out;
  wire             aw_client;
  wire [LEN_W-1:0] aw_len;

  wire             aw_held_valid;
  wire             aw_show;

  hsl_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc),
      .in_ready (aw_in_ready),
      .in_data  ({burst_client, burst_addr, burst_len}),
      .out_valid(aw_held_valid),
      .out_ready(m_axi_awready && aw_show),
      .out_data (aw_out)
  );

  // HALT AFTER A COMPLETION WRITE ERROR
  // An error B on the completion client's ID stops every AW not yet shown.
  // An AW already on the port stays until its handshake, and its W beats go
  // out, so the port is left with no half-written burst.
  reg halt_q;
  reg aw_shown_q;  // AW on the port in the last cycle and not taken

  assign aw_show = !halt_q || aw_shown_q;
  assign m_axi_awvalid = aw_held_valid && aw_show;

  assign {aw_client, m_axi_awaddr, aw_len} = aw_out;
  assign m_axi_awid = {{(HSL_AXI_ID_W - 1) {1'b0}}, aw_client};
  assign m_axi_awlen = {{(HSL_AXI_LEN_W - LEN_W) {1'b0}}, aw_len};
  assign m_axi_awsize = HSL_AXI_SIZE_32B;
  assign m_axi_awburst = HSL_AXI_BURST_INCR;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  // W ORDER QUEUE
  wire              order_out_valid;
  wire              order_out_ready;
  wire [WORD_W-1:0] order_out_data;

  hsl_fifo #(
      .WIDTH  (WORD_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc),
      .in_ready (order_in_ready),
      .in_data  ({burst_client, burst_len, burst_meta[META_CLASS_LSB+:HSL_CLASS_W]}),
      .out_valid(order_out_valid),
      .out_ready(order_out_ready),
      .out_data (order_out_data),
      .count    (unused_order_count)
  );

  // SOURCE READ QUEUE
  wire             src_cmd_valid;
  wire             src_cmd_ready;
  wire [SRC_W-1:0] src_cmd;

  hsl_fifo #(
      .WIDTH  (SRC_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_src_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc && burst_client),
      .in_ready (src_cmd_in_ready),
      .in_data  ({burst_len, burst_glb[GLB_USED_W-1:0]}),
      .out_valid(src_cmd_valid),
      .out_ready(src_cmd_ready),
      .out_data (src_cmd),
      .count    (unused_src_cmd_count)
  );

  // SOURCE READS
  // A read is started only while the prefetch FIFO has room for it and for
  // every read already granted, so returning data is never dropped.
  reg                         src_req_q;
  reg  [      GLB_USED_W-1:0] src_addr_q;
  reg  [           LEN_W-1:0] src_offset_q;
  reg  [          WAIT_W-1:0] src_wait_q;  // granted, word not yet returned
  wire [PREFETCH_COUNT_W-1:0] prefetch_count;
  wire                        src_slot_free;
  wire                        src_in_flight;
  wire                        src_issue;
  wire                        src_cmd_end;

  assign src_slot_free = !src_req_q || glb_src_gnt;
  assign src_in_flight = src_req_q && glb_src_gnt;
  assign src_issue = src_slot_free && src_cmd_valid &&
      (({1'b0, prefetch_count} + {{(PREFETCH_COUNT_W + 1 - WAIT_W) {1'b0}}, src_wait_q}
        + {{PREFETCH_COUNT_W{1'b0}}, src_in_flight}) < PREFETCH_LIMIT);
  assign src_cmd_end = (src_offset_q == src_cmd[SRC_LEN_LSB+:LEN_W]);
  assign src_cmd_ready = src_issue && src_cmd_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_req_q    <= 1'b0;
      src_offset_q <= {LEN_W{1'b0}};
      src_wait_q   <= {WAIT_W{1'b0}};
    end else begin
      if (src_in_flight && !glb_src_rvalid) begin
        src_wait_q <= src_wait_q + 1'b1;
      end else if (!src_in_flight && glb_src_rvalid) begin
        src_wait_q <= src_wait_q - 1'b1;
      end
      if (src_slot_free) begin
        src_req_q <= src_issue;
      end
      if (src_issue) begin
        src_offset_q <= src_cmd_end ? {LEN_W{1'b0}} : src_offset_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (src_issue) begin
      src_addr_q <= src_cmd[SRC_GLB_LSB+:GLB_USED_W] + {{(GLB_USED_W - LEN_W) {1'b0}}, src_offset_q};
    end
  end

  assign glb_src_req = src_req_q;
  assign glb_src_we = 1'b0;
  assign glb_src_addr = {{(HSL_GLB_ADDR_W - GLB_USED_W) {1'b0}}, src_addr_q};
  assign glb_src_wdata = {HSL_DATA_W{1'b0}};

  // PREFETCH QUEUE
  wire                  prefetch_valid;
  wire                  prefetch_ready;
  wire [HSL_DATA_W-1:0] prefetch_data;

  hsl_fifo #(
      .WIDTH  (HSL_DATA_W),
      .DEPTH  (PREFETCH_DEPTH),
      .COUNT_W(PREFETCH_COUNT_W)
  ) u_prefetch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (glb_src_rvalid),
      .in_ready (unused_prefetch_in_ready),
      .in_data  (glb_src_rdata),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_ready),
      .out_data (prefetch_data),
      .count    (prefetch_count)
  );

  // W AFTER ITS AW
  // A burst's beats enter the W channel only once its AW has been shown, so
  // a halted AW never leaves W beats behind on the port. Bursts are shown
  // and sent in the same order, so a count of shown bursts not yet sent
  // is enough.
  reg  [QUEUE_COUNT_W-1:0] aw_ahead_q;
  wire                     aw_show_new;
  wire                     w_allowed;
  wire                     w_burst_sent;

  assign aw_show_new = m_axi_awvalid && !aw_shown_q;
  assign w_allowed = (aw_ahead_q != {QUEUE_COUNT_W{1'b0}}) || aw_show_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= {QUEUE_COUNT_W{1'b0}};
    end else if (aw_show_new && !w_burst_sent) begin
      aw_ahead_q <= aw_ahead_q + 1'b1;
    end else if (w_burst_sent && !aw_show_new) begin
      aw_ahead_q <= aw_ahead_q - 1'b1;
    end
  end

  // W BEATS
  localparam integer W_W = HSL_CLASS_W + 1 + HSL_DATA_W;

  reg  [     LEN_W-1:0] w_beat_q;
  wire                  order_client;
  wire [     LEN_W-1:0] order_len;
  wire                  beat_valid;
  wire [HSL_DATA_W-1:0] beat_data;
  wire                  beat_last;
  wire                  w_in_ready;
  wire                  w_push;
  wire [       W_W-1:0] w_out;

  assign order_client = order_out_data[WORD_CLIENT_BIT];
  assign order_len = order_out_data[WORD_LEN_LSB+:LEN_W];
  assign beat_valid = order_client ? prefetch_valid : inline_out_valid;
  assign beat_data = order_client ? prefetch_data : inline_out_data;
  assign beat_last = (w_beat_q == order_len);
  assign w_push = order_out_valid && beat_valid && w_in_ready && w_allowed;

  assign prefetch_ready = w_push && order_client;
  assign inline_out_ready = w_push && !order_client;
  assign order_out_ready = w_push && beat_last;
  assign w_burst_sent = order_out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= {LEN_W{1'b0}};
    end else if (w_push) begin
      w_beat_q <= beat_last ? {LEN_W{1'b0}} : w_beat_q + 1'b1;
    end
  end

  hsl_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (w_in_ready),
      .in_data  ({order_out_data[WORD_CLASS_LSB+:HSL_CLASS_W], beat_last, beat_data}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata = w_out[HSL_DATA_W-1:0];
  assign m_axi_wlast = w_out[HSL_DATA_W];
  assign m_axi_wstrb = {HSL_STRB_W{1'b1}};

  reg                   prf_beat_q;
  reg [HSL_CLASS_W-1:0] prf_class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prf_beat_q <= 1'b0;
    end else begin
      prf_beat_q <= m_axi_wvalid && m_axi_wready;
    end
  end

  always @(posedge clk) begin
    prf_class_q <= w_out[HSL_DATA_W+1+:HSL_CLASS_W];
  end

  assign prf_beat  = prf_beat_q;
  assign prf_class = prf_class_q;

  // RESPONSE QUEUES
  wire [     CLIENTS-1:0] resp_out_ready;
  wire [RESP_ENTRY_W-1:0] resp_out_data  [0:CLIENTS-1];

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_resp
      hsl_fifo #(
          .WIDTH  (RESP_ENTRY_W),
          .DEPTH  (QUEUE_DEPTH),
          .COUNT_W(QUEUE_COUNT_W)
      ) u_resp_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (alloc && (burst_client == c)),
          .in_ready (resp_in_ready[c]),
          .in_data  ({burst_last, burst_meta[META_CLIENT_BIT-1:0]}),
          .out_valid(unused_resp_out_valid[c]),
          .out_ready(resp_out_ready[c]),
          .out_data (resp_out_data[c]),
          .count    (unused_resp_count[c*QUEUE_COUNT_W+:QUEUE_COUNT_W])
      );
    end
  endgenerate

  // B CHANNEL
  // Each client has its own ID, so the head of its queue is the burst that
  // a B response answers. The worst response is kept per client.
  reg  [             1:0] worst_q       [0:CLIENTS-1];
  wire                    b_client;
  wire [RESP_ENTRY_W-1:0] b_entry;
  wire [             1:0] b_worst;
  wire                    done_in_ready;
  wire                    done_push;
  wire [ HSL_DDONE_W-1:0] done_next;

  assign m_axi_bready = done_in_ready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_client = m_axi_bid[0];
  assign b_entry = resp_out_data[b_client];
  assign b_worst = (m_axi_bresp > worst_q[b_client]) ? m_axi_bresp : worst_q[b_client];
  assign resp_out_ready[0] = b_fire && !b_client;
  assign resp_out_ready[1] = b_fire && b_client;
  assign done_push = b_fire && b_entry[RESP_ENTRY_LAST_BIT];

  assign done_next[HSL_DDONE_TAG_LSB+:HSL_DREQ_TAG_W] = b_entry[META_TAG_LSB+:HSL_DREQ_TAG_W];
  assign done_next[HSL_DDONE_RESP_LSB+:2] = b_worst;
  assign done_next[HSL_DDONE_CLASS_LSB+:HSL_CLASS_W] = b_entry[META_CLASS_LSB+:HSL_CLASS_W];
  assign done_next[HSL_DDONE_SLOT_LSB+:HSL_SLOT_W] = b_entry[META_JSLOT_LSB+:HSL_SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_q     <= 1'b0;
      aw_shown_q <= 1'b0;
    end else begin
      if (b_fire && !b_client && (m_axi_bresp != HSL_RESP_OKAY)) begin
        halt_q <= 1'b1;
      end
      aw_shown_q <= m_axi_awvalid && !m_axi_awready;
    end
  end

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CLIENTS; i = i + 1) begin
        worst_q[i] <= HSL_RESP_OKAY;
      end
    end else if (b_fire) begin
      worst_q[b_client] <= b_entry[RESP_ENTRY_LAST_BIT] ? HSL_RESP_OKAY : b_worst;
    end
  end

  // DONE QUEUE
  wire                 done_out_valid;
  wire [HSL_DDONE_W:0] done_out_data;
  wire                 done_client;

  hsl_fifo #(
      .WIDTH  (HSL_DDONE_W + 1),
      .DEPTH  (DONE_DEPTH),
      .COUNT_W(DONE_COUNT_W)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_ready (done_in_ready),
      .in_data  ({b_client, done_next}),
      .out_valid(done_out_valid),
      .out_ready(done_out_valid && wr_done_ready[done_client]),
      .out_data (done_out_data),
      .count    (unused_done_count)
  );

  assign done_client = done_out_data[HSL_DDONE_W];
  assign wr_done_valid[0] = done_out_valid && !done_client;
  assign wr_done_valid[1] = done_out_valid && done_client;
  assign wr_done = done_out_data[HSL_DDONE_W-1:0];

  // UNREAD BITS
  // Write IDs are 0 and 1, byte counts are whole beats and buffer addresses
  // use only the bank and word bits of the build.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_AXI_ID_W-2:0] unused_bid = m_axi_bid[HSL_AXI_ID_W-1:1];
  wire [HSL_BEAT_SHIFT-1:0] unused_bytes = req_sel[HSL_DREQ_BYTES_LSB+:HSL_BEAT_SHIFT];
  wire [HSL_GLB_ADDR_W-GLB_USED_W-1:0] unused_glb_top = burst_glb[HSL_GLB_ADDR_W-1:GLB_USED_W];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

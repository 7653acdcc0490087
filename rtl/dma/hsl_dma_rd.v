// DMA read engine with a 16-slot reorder buffer that returns data in issue order.
module hsl_dma_rd #(
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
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
    glb_fill_req,
    glb_fill_we,
    glb_fill_addr,
    glb_fill_wdata,
    glb_fill_gnt,
    prf_beat,
    prf_class
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  localparam integer CLIENTS = HSL_DMA_RD_CLIENTS;
  localparam integer DATA_CLIENTS = 2;
  localparam integer CLIENT_W = 2;
  localparam integer BEATS_W = HSL_DREQ_BYTES_W - HSL_BEAT_SHIFT;
  localparam integer LEN_W = 3;
  localparam integer SLOTS = HSL_MAX_RD_OUTSTANDING;
  localparam integer SLOT_W = 4;
  localparam integer USED_W = SLOT_W + 1;
  localparam integer ARRIVED_W = LEN_W + 1;
  localparam integer ROB_DEPTH = SLOTS * HSL_MAX_BURST_BEATS;
  localparam integer ROB_ADDR_W = SLOT_W + LEN_W;
  localparam integer GLB_USED_W = HSL_GLB_BANK_W + GLB_ROW_W;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = 3;
  localparam [USED_W-1:0] SLOTS_FULL = SLOTS[USED_W-1:0];
  localparam [OUT_COUNT_W:0] OUT_LIMIT = OUT_DEPTH[OUT_COUNT_W:0];

  // SPLITTER METADATA
  localparam integer META_JSLOT_LSB = 0;
  localparam integer META_CLASS_LSB = META_JSLOT_LSB + HSL_SLOT_W;
  localparam integer META_TAG_LSB = META_CLASS_LSB + HSL_CLASS_W;
  localparam integer META_CLIENT_LSB = META_TAG_LSB + HSL_DREQ_TAG_W;
  localparam integer META_W = META_CLIENT_LSB + CLIENT_W;

  // OUTPUT ENTRY
  localparam integer OUT_GLB_LSB = 0;
  localparam integer OUT_META_LSB = OUT_GLB_LSB + HSL_GLB_ADDR_W;
  localparam integer OUT_LAST_BIT = OUT_META_LSB + META_W;
  localparam integer OUT_RESP_LSB = OUT_LAST_BIT + 1;
  localparam integer OUT_DATA_LSB = OUT_RESP_LSB + 2;
  localparam integer OUT_W = OUT_DATA_LSB + HSL_DATA_W;

  input wire clk;
  input wire rst_n;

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
  // Beats are counted per slot, so RLAST is checked only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire m_axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // CLIENTS
  input wire [CLIENTS-1:0] rd_req_valid;
  output wire [CLIENTS-1:0] rd_req_ready;
  input wire [CLIENTS*HSL_DREQ_W-1:0] rd_req;
  output wire [DATA_CLIENTS-1:0] rd_valid;
  input wire [DATA_CLIENTS-1:0] rd_ready;
  output wire [HSL_DATA_W-1:0] rd_data;
  output wire [HSL_AXI_RESP_W-1:0] rd_resp;
  output wire rd_last;
  output wire [HSL_DREQ_TAG_W-1:0] rd_tag;
  output wire [CLIENTS-DATA_CLIENTS-1:0] rd_done_valid;
  input wire [CLIENTS-DATA_CLIENTS-1:0] rd_done_ready;
  output wire [HSL_DDONE_W-1:0] rd_done;
  input wire [HSL_NUM_SLOTS-1:0] rd_kill;  // job slots whose tile reads are dropped

  // GLOBAL BUFFER FILL PORT
  output wire glb_fill_req;
  output wire glb_fill_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_fill_addr;
  output wire [HSL_DATA_W-1:0] glb_fill_wdata;
  input wire glb_fill_gnt;

  // PERFORMANCE EVENT
  output wire prf_beat;
  output wire [HSL_CLASS_W-1:0] prf_class;

  integer i;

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
  wire [   CLIENTS-1:0] arb_req;
  wire [   CLIENTS-1:0] arb_grant;
  wire                  split_in_ready;
  wire                  req_fire;
  reg  [HSL_DREQ_W-1:0] req_sel;
  reg  [  CLIENT_W-1:0] req_client;

  assign arb_req = rd_req_valid & {CLIENTS{active_q}};
  assign rd_req_ready = arb_grant & {CLIENTS{split_in_ready}};
  assign req_fire = |(rd_req_valid & rd_req_ready);

  hsl_arb_age #(
      .N(CLIENTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .advance(req_fire),
      .grant  (arb_grant)
  );

  always @(*) begin
    req_sel    = {HSL_DREQ_W{1'b0}};
    req_client = {CLIENT_W{1'b0}};
    for (i = 0; i < CLIENTS; i = i + 1) begin
      if (arb_grant[i]) begin
        req_sel    = req_sel | rd_req[i*HSL_DREQ_W+:HSL_DREQ_W];
        req_client = req_client | i[CLIENT_W-1:0];
      end
    end
  end

  // SPLITTER
  wire [    HSL_ADDR_W-1:0] split_addr;
  wire [         LEN_W-1:0] split_len;
  wire [HSL_GLB_ADDR_W-1:0] split_glb;
  wire                      split_last;
  wire [        META_W-1:0] split_meta;
  wire                      split_valid;
  wire                      split_ready;
  wire [        META_W-1:0] req_meta;

  assign req_meta = {
    req_client,
    req_sel[HSL_DREQ_TAG_LSB+:HSL_DREQ_TAG_W],
    req_sel[HSL_DREQ_CLASS_LSB+:HSL_CLASS_W],
    req_sel[HSL_DREQ_SLOT_LSB+:HSL_SLOT_W]
  };

  hsl_dma_split #(
      .META_W(META_W)
  ) u_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (req_fire),
      .in_ready   (split_in_ready),
      .in_addr    (req_sel[HSL_DREQ_ADDR_LSB+:HSL_ADDR_W]),
      .in_beats   (req_sel[HSL_DREQ_BYTES_LSB+HSL_BEAT_SHIFT+:BEATS_W]),
      .in_glb     (req_sel[HSL_DREQ_GLB_LSB+:HSL_GLB_ADDR_W]),
      .in_meta    (req_meta),
      .burst_valid(split_valid),
      .burst_ready(split_ready),
      .burst_addr (split_addr),
      .burst_len  (split_len),
      .burst_glb  (split_glb),
      .burst_last (split_last),
      .burst_meta (split_meta)
  );

  // BURST QUEUE
  // Allocation depends on the R beat that frees a slot, so the queue keeps
  // that path out of the splitter and the client request ready.
  localparam integer BURST_W = HSL_ADDR_W + LEN_W + HSL_GLB_ADDR_W + 1 + META_W;
  localparam integer BURST_DEPTH = 2;
  localparam integer BURST_COUNT_W = 2;

  wire [       BURST_W-1:0] burst_out;
  wire [    HSL_ADDR_W-1:0] burst_addr;
  wire [         LEN_W-1:0] burst_len;
  wire [HSL_GLB_ADDR_W-1:0] burst_glb;
  wire                      burst_last;
  wire [        META_W-1:0] burst_meta;
  wire                      burst_valid;
  wire                      burst_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ BURST_COUNT_W-1:0] burst_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hsl_fifo #(
      .WIDTH  (BURST_W),
      .DEPTH  (BURST_DEPTH),
      .COUNT_W(BURST_COUNT_W)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (split_valid),
      .in_ready (split_ready),
      .in_data  ({split_addr, split_len, split_glb, split_last, split_meta}),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data (burst_out),
      .count    (burst_count)
  );

  assign {burst_addr, burst_len, burst_glb, burst_last, burst_meta} = burst_out;

  // SLOT ALLOCATION
  // A burst takes the next reorder slot in issue order and uses the slot
  // number as its AXI ID. A slot is freed when its last beat leaves the
  // buffer, which is never before that beat is on the R channel, so an ID is
  // not reused while its burst is outstanding.
  reg  [SLOT_W-1:0] alloc_slot_q;
  reg  [SLOT_W-1:0] head_slot_q;
  reg  [USED_W-1:0] used_q;
  wire              ar_in_ready;
  wire              alloc;
  wire              free;

  // A slot freed by the drain is taken again in the same cycle and its AR is
  // presented in the next. With the last beat bypassed, an ID is idle for
  // one cycle between its last R beat and its next AR.
  assign burst_ready = ar_in_ready && ((used_q != SLOTS_FULL) || free);
  assign alloc = burst_valid && burst_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_slot_q <= {SLOT_W{1'b0}};
      used_q       <= {USED_W{1'b0}};
    end else begin
      if (alloc) begin
        alloc_slot_q <= alloc_slot_q + 1'b1;
      end
      if (alloc && !free) begin
        used_q <= used_q + 1'b1;
      end else if (free && !alloc) begin
        used_q <= used_q - 1'b1;
      end
    end
  end

  // BURST TABLE
  // An allocated burst is written into the table one cycle later, which keeps
  // the R beat that frees a slot off the write enables of the whole table.
  // Its first R beat comes two cycles after the allocation at the earliest,
  // and the next-head length below bypasses the staged entry.
  reg [         LEN_W-1:0] table_len_q   [0:SLOTS-1];
  reg                      table_last_q  [0:SLOTS-1];
  reg [HSL_GLB_ADDR_W-1:0] table_glb_q   [0:SLOTS-1];
  reg [        META_W-1:0] table_meta_q  [0:SLOTS-1];
  reg                      stage_valid_q;
  reg [        SLOT_W-1:0] stage_slot_q;
  reg [         LEN_W-1:0] stage_len_q;
  reg                      stage_last_q;
  reg [HSL_GLB_ADDR_W-1:0] stage_glb_q;
  reg [        META_W-1:0] stage_meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= alloc;
    end
  end

  always @(posedge clk) begin
    stage_slot_q <= alloc_slot_q;
    stage_len_q  <= burst_len;
    stage_last_q <= burst_last;
    stage_glb_q  <= burst_glb;
    stage_meta_q <= burst_meta;
    if (stage_valid_q) begin
      table_len_q[stage_slot_q]  <= stage_len_q;
      table_last_q[stage_slot_q] <= stage_last_q;
      table_glb_q[stage_slot_q]  <= stage_glb_q;
      table_meta_q[stage_slot_q] <= stage_meta_q;
    end
  end

  // AR CHANNEL
  localparam integer AR_W = HSL_AXI_ID_W + HSL_ADDR_W + LEN_W + HSL_SLOT_W + 1;
  localparam integer KILL_SPACE = 1 << HSL_SLOT_W;

  wire [      AR_W-1:0] ar_out;
  wire [     LEN_W-1:0] ar_len;
  wire [HSL_SLOT_W-1:0] ar_jslot;
  wire                  ar_tile;
  wire                  ar_held_valid;
  wire                  ar_drop;
  wire                  burst_tile;

  // Tile descriptor and load clients
  assign burst_tile = burst_meta[META_CLIENT_LSB] ^ burst_meta[META_CLIENT_LSB+1];

  hsl_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc),
      .in_ready (ar_in_ready),
      .in_data  ({
        alloc_slot_q, burst_addr, burst_len, burst_meta[META_JSLOT_LSB+:HSL_SLOT_W], burst_tile
      }),
      .out_valid(ar_held_valid),
      .out_ready(m_axi_arready || ar_drop),
      .out_data (ar_out)
  );

  assign {m_axi_arid, m_axi_araddr, ar_len, ar_jslot, ar_tile} = ar_out;

  // ABORTED JOBS
  // A tile read of a killed job that has not been shown on AR is taken off
  // the skid instead, and its reorder slot drains without data, so the
  // client still gets every beat and done in order. The kill register is set
  // no later than the edge of the ABORT's B handshake, so no such read is
  // shown after it.
  reg  [   HSL_NUM_SLOTS-1:0] kill_q;
  reg                         ar_shown_q;  // AR on the port in the last cycle and not taken
  wire [      KILL_SPACE-1:0] kill_pad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q     <= {HSL_NUM_SLOTS{1'b0}};
      ar_shown_q <= 1'b0;
    end else begin
      kill_q     <= rd_kill;
      ar_shown_q <= m_axi_arvalid && !m_axi_arready;
    end
  end

  assign kill_pad = {{(KILL_SPACE - HSL_NUM_SLOTS) {1'b0}}, kill_q};
  assign ar_drop = ar_held_valid && ar_tile && kill_pad[ar_jslot] && !ar_shown_q;
  assign m_axi_arvalid = ar_held_valid && !ar_drop;
  assign m_axi_arlen = {{(HSL_AXI_LEN_W - LEN_W) {1'b0}}, ar_len};
  assign m_axi_arsize = HSL_AXI_SIZE_32B;
  assign m_axi_arburst = HSL_AXI_BURST_INCR;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;

  // R ARRIVAL
  // Every R beat has a reserved slot, so the channel is never stalled.
  // Beats of one ID arrive in order, so a count per slot places the next
  // beat and tells the drain how far the slot has filled.
  reg  [ARRIVED_W-1:0] arrived_q[0:SLOTS-1];
  wire                 r_fire;
  wire [ARRIVED_W-1:0] r_index;

  assign m_axi_rready = active_q;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign r_index = arrived_q[m_axi_rid];

  // HEAD SLOT
  // The head state is kept in registers, so an R beat that frees the head
  // slot reaches the allocation through a few gates.
  reg  [    LEN_W-1:0] head_beat_q;
  reg  [ARRIVED_W-1:0] head_pending_q;  // received and not yet drained
  reg                  head_last_q;  // head_beat_q is the last beat of the burst
  reg                  head_phantom_q;  // head burst dropped before its AR
  reg                  beat_valid_q;
  reg  [   SLOT_W-1:0] beat_slot_q;
  reg  [    LEN_W-1:0] beat_index_q;
  wire                 r_head;
  wire                 head_awaited;  // next beat not yet on R
  wire                 head_in_capture;
  wire                 head_in_ram;
  wire                 credit;
  wire                 bypass;
  wire                 drain_ram;
  wire                 drain;

  assign r_head = r_fire && (m_axi_rid == head_slot_q);
  assign head_awaited = (head_pending_q == {ARRIVED_W{1'b0}});
  assign head_in_capture = beat_valid_q && (beat_slot_q == head_slot_q) &&
      (beat_index_q == head_beat_q);
  assign head_in_ram = (!head_awaited && !head_in_capture) || head_phantom_q;

  // DRAIN SOURCE
  // The beat the head is waiting for skips the buffer. Any other beat is
  // read from the buffer once its write has completed. A dropped burst
  // drains at once, and its beats carry zeros (below).
  assign bypass = r_head && head_awaited && credit;
  assign drain_ram = head_in_ram && credit;
  assign drain = bypass || drain_ram;
  assign free = drain && head_last_q;

  // BEAT CAPTURE
  reg                   beat_seen_q;
  reg [ HSL_DATA_W-1:0] beat_data_q;
  reg [            1:0] beat_resp_q;
  reg [HSL_CLASS_W-1:0] beat_class_q;
  reg                   prf_beat_q;
  reg [HSL_CLASS_W-1:0] prf_class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_seen_q  <= 1'b0;
      prf_beat_q   <= 1'b0;
    end else begin
      beat_valid_q <= r_fire && !bypass;
      beat_seen_q  <= r_fire;
      prf_beat_q   <= beat_seen_q;
    end
  end

  // The class is looked up on arrival, because the slot of a bypassed last
  // beat is written by the next allocation in the same cycle.
  always @(posedge clk) begin
    if (r_fire) begin
      beat_slot_q  <= m_axi_rid;
      beat_index_q <= r_index[LEN_W-1:0];
      beat_data_q  <= m_axi_rdata;
      beat_resp_q  <= m_axi_rresp;
      beat_class_q <= table_meta_q[m_axi_rid][META_CLASS_LSB+:HSL_CLASS_W];
    end
    prf_class_q <= beat_class_q;
  end

  assign prf_beat  = prf_beat_q;
  assign prf_class = prf_class_q;

  // Clearing on free comes after the arrival update, because the beat that
  // frees a slot also counts on it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        arrived_q[i] <= {ARRIVED_W{1'b0}};
      end
    end else begin
      if (r_fire) begin
        arrived_q[m_axi_rid] <= r_index + 1'b1;
      end
      if (drain_ram && head_phantom_q) begin
        arrived_q[head_slot_q] <= arrived_q[head_slot_q] + 1'b1;
      end
      if (free) begin
        arrived_q[head_slot_q] <= {ARRIVED_W{1'b0}};
      end
    end
  end

  // REORDER BUFFER
  reg  [           1:0] resp_q      [0:ROB_DEPTH-1];
  wire [ROB_ADDR_W-1:0] rob_wr_addr;
  wire [ROB_ADDR_W-1:0] rob_rd_addr;
  wire [HSL_DATA_W-1:0] rob_rd_data;

  assign rob_wr_addr = {beat_slot_q, beat_index_q};
  assign rob_rd_addr = {head_slot_q, head_beat_q};

  hsl_ram_1r1w #(
      .WIDTH (HSL_DATA_W),
      .DEPTH (ROB_DEPTH),
      .ADDR_W(ROB_ADDR_W)
  ) u_rob (
      .clk    (clk),
      .rd_en  (drain_ram),
      .rd_addr(rob_rd_addr),
      .rd_data(rob_rd_data),
      .wr_en  (beat_valid_q),
      .wr_addr(rob_wr_addr),
      .wr_data(beat_data_q)
  );

  always @(posedge clk) begin
    if (beat_valid_q) begin
      resp_q[rob_wr_addr] <= beat_resp_q;
    end
  end

  // DRAIN
  wire [OUT_COUNT_W-1:0] out_count;
  reg                    pend_q;
  reg                    pend_bypass_q;
  reg                    pend_phantom_q;

  assign credit = ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, pend_q}) < OUT_LIMIT;

  // NEXT HEAD
  // The slot after the head may be allocated in the cycle the head is freed,
  // so its length is taken from the burst queue then.
  wire [   SLOT_W-1:0] head_next_slot;
  wire [ARRIVED_W-1:0] next_pending;
  wire [    LEN_W-1:0] next_len;
  wire [    LEN_W-1:0] head_len;
  wire [    LEN_W-1:0] head_beat_next;
  wire [ARRIVED_W-1:0] pending_kept;

  assign head_next_slot = head_slot_q + 1'b1;
  assign next_pending = arrived_q[head_next_slot] +
      {{(ARRIVED_W - 1) {1'b0}}, r_fire && (m_axi_rid == head_next_slot)};
  assign next_len = (alloc && (alloc_slot_q == head_next_slot)) ? burst_len :
      (stage_valid_q && (stage_slot_q == head_next_slot)) ? stage_len_q :
      table_len_q[head_next_slot];
  assign head_len = table_len_q[head_slot_q];
  assign head_beat_next = head_beat_q + 1'b1;
  assign pending_kept = head_pending_q + {{(ARRIVED_W - 1) {1'b0}}, r_head} -
      {{(ARRIVED_W - 1) {1'b0}}, drain && !head_phantom_q};

  // DROPPED SLOTS
  // A slot is marked when its AR is dropped and cleared when it is freed.
  reg  [SLOTS-1:0] phantom_q;
  wire             next_phantom;

  assign next_phantom = phantom_q[head_next_slot] || (ar_drop && (m_axi_arid == head_next_slot));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phantom_q      <= {SLOTS{1'b0}};
      head_phantom_q <= 1'b0;
    end else begin
      if (ar_drop) begin
        phantom_q[m_axi_arid] <= 1'b1;
      end
      if (free) begin
        phantom_q[head_slot_q] <= 1'b0;
        head_phantom_q         <= next_phantom;
      end else if (ar_drop && (m_axi_arid == head_slot_q)) begin
        head_phantom_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_slot_q    <= {SLOT_W{1'b0}};
      head_beat_q    <= {LEN_W{1'b0}};
      head_pending_q <= {ARRIVED_W{1'b0}};
      head_last_q    <= 1'b0;
      pend_q         <= 1'b0;
      pend_bypass_q  <= 1'b0;
      pend_phantom_q <= 1'b0;
    end else begin
      pend_q         <= drain;
      pend_bypass_q  <= bypass;
      pend_phantom_q <= drain && head_phantom_q;
      if (free) begin
        head_slot_q    <= head_next_slot;
        head_beat_q    <= {LEN_W{1'b0}};
        head_pending_q <= next_pending;
        head_last_q    <= (next_len == {LEN_W{1'b0}});
      end else begin
        head_pending_q <= pending_kept;
        if (drain) begin
          head_beat_q <= head_beat_next;
          head_last_q <= (head_beat_next == head_len);
        end else if (alloc && (used_q == {USED_W{1'b0}})) begin
          head_last_q <= (burst_len == {LEN_W{1'b0}});
        end
      end
    end
  end

  // Read metadata is staged beside the RAM read so both reach the FIFO
  // together. A bypassed beat is still in the capture register then.
  reg  [               1:0] pend_resp_q;
  reg                       pend_last_q;
  reg  [        META_W-1:0] pend_meta_q;
  reg  [HSL_GLB_ADDR_W-1:0] pend_glb_q;
  wire [    HSL_DATA_W-1:0] pend_data;
  wire [               1:0] pend_resp;

  always @(posedge clk) begin
    if (drain) begin
      pend_resp_q <= resp_q[rob_rd_addr];
      pend_last_q <= table_last_q[head_slot_q] && head_last_q;
      pend_meta_q <= table_meta_q[head_slot_q];
      pend_glb_q  <= table_glb_q[head_slot_q] + {{(HSL_GLB_ADDR_W - LEN_W) {1'b0}}, head_beat_q};
    end
  end

  // A dropped burst's beats carry zeros and OKAY, not stale buffer words.
  assign pend_data = pend_phantom_q ? {HSL_DATA_W{1'b0}} :
      pend_bypass_q ? beat_data_q : rob_rd_data;
  assign pend_resp = pend_phantom_q ? HSL_RESP_OKAY : pend_bypass_q ? beat_resp_q : pend_resp_q;

  // OUTPUT QUEUE
  wire             out_valid;
  wire             out_ready;
  wire [OUT_W-1:0] out_data;
  // The drain credit keeps room for every read, so the FIFO ready is only
  // checked by assertion.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  hsl_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_q),
      .in_ready (out_in_ready),
      .in_data  ({pend_data, pend_resp, pend_last_q, pend_meta_q, pend_glb_q}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  wire [      CLIENT_W-1:0] out_client;
  wire [HSL_DREQ_TAG_W-1:0] out_tag;
  wire [   HSL_CLASS_W-1:0] out_class;
  wire [    HSL_SLOT_W-1:0] out_jslot;
  wire [               1:0] out_resp;
  wire                      out_last;
  wire                      out_fill;

  assign out_client = out_data[OUT_META_LSB+META_CLIENT_LSB+:CLIENT_W];
  assign out_tag = out_data[OUT_META_LSB+META_TAG_LSB+:HSL_DREQ_TAG_W];
  assign out_class = out_data[OUT_META_LSB+META_CLASS_LSB+:HSL_CLASS_W];
  assign out_jslot = out_data[OUT_META_LSB+META_JSLOT_LSB+:HSL_SLOT_W];
  assign out_resp = out_data[OUT_RESP_LSB+:2];
  assign out_last = out_data[OUT_LAST_BIT];
  assign out_fill = out_client[1];

  // DATA CLIENTS
  assign rd_valid[0] = out_valid && !out_fill && !out_client[0];
  assign rd_valid[1] = out_valid && !out_fill && out_client[0];
  assign rd_data = out_data[OUT_DATA_LSB+:HSL_DATA_W];
  assign rd_resp = out_resp;
  assign rd_last = out_last;
  assign rd_tag = out_tag;

  // FILL CLIENTS
  // The last beat of a fill request waits for the done register, so its
  // done can be loaded in the cycle the write is granted.
  reg                    done_valid_q;
  reg                    done_client_q;
  reg  [HSL_DDONE_W-1:0] done_q;
  reg  [            1:0] fill_worst_q;
  wire [            1:0] fill_worst;
  wire                   fill_fire;
  wire [HSL_DDONE_W-1:0] done_next;

  assign glb_fill_req = out_valid && out_fill && (!out_last || !done_valid_q);
  assign glb_fill_we = 1'b1;
  assign glb_fill_addr = {
    {(HSL_GLB_ADDR_W - GLB_USED_W) {1'b0}}, out_data[OUT_GLB_LSB+:GLB_USED_W]
  };
  assign glb_fill_wdata = out_data[OUT_DATA_LSB+:HSL_DATA_W];
  assign fill_fire = glb_fill_req && glb_fill_gnt;
  assign fill_worst = (out_resp > fill_worst_q) ? out_resp : fill_worst_q;

  assign done_next[HSL_DDONE_TAG_LSB+:HSL_DREQ_TAG_W] = out_tag;
  assign done_next[HSL_DDONE_RESP_LSB+:2] = fill_worst;
  assign done_next[HSL_DDONE_CLASS_LSB+:HSL_CLASS_W] = out_class;
  assign done_next[HSL_DDONE_SLOT_LSB+:HSL_SLOT_W] = out_jslot;

  assign out_ready = out_fill ? (glb_fill_req && glb_fill_gnt) : rd_ready[out_client[0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q  <= 1'b0;
      done_client_q <= 1'b0;
      done_q        <= {HSL_DDONE_W{1'b0}};
      fill_worst_q  <= HSL_RESP_OKAY;
    end else begin
      if (fill_fire && out_last) begin
        done_valid_q  <= 1'b1;
        done_client_q <= out_client[0];
        done_q        <= done_next;
        fill_worst_q  <= HSL_RESP_OKAY;
      end else begin
        if (fill_fire) begin
          fill_worst_q <= fill_worst;
        end
        if (done_valid_q && rd_done_ready[done_client_q]) begin
          done_valid_q <= 1'b0;
        end
      end
    end
  end

  assign rd_done_valid[0] = done_valid_q && !done_client_q;
  assign rd_done_valid[1] = done_valid_q && done_client_q;
  assign rd_done = done_q;

endmodule

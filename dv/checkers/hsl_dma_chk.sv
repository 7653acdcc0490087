// Bound assertions for hsl_dma and its read and write engines.
module hsl_dma_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] rd_req_valid,
    input logic [  3:0] rd_req_ready,
    input logic [359:0] rd_req,
    input logic [  1:0] rd_valid,
    input logic [  1:0] rd_ready,
    input logic [255:0] rd_data,
    input logic [  1:0] rd_resp,
    input logic         rd_last,
    input logic [  3:0] rd_tag,
    input logic [  1:0] rd_done_valid,
    input logic [  1:0] rd_done_ready,
    input logic [ 11:0] rd_done,
    input logic [  1:0] wr_req_valid,
    input logic [  1:0] wr_req_ready,
    input logic [179:0] wr_req,
    input logic [  1:0] wr_done_valid,
    input logic [  1:0] wr_done_ready,
    input logic [ 11:0] wr_done,
    input logic         glb_fill_req,
    input logic         glb_fill_we,
    input logic [ 15:0] glb_fill_addr,
    input logic [255:0] glb_fill_wdata,
    input logic         glb_fill_gnt,
    input logic         glb_src_req,
    input logic [ 15:0] glb_src_addr,
    input logic         glb_src_gnt,
    input logic         glb_src_rvalid,
    input logic         dma_prf_rd_beat,
    input logic         dma_prf_wr_beat
);

  `include "hsl_defs.vh"

  localparam int REQ_W = 90;

  wire  ar_fire = m_axi_arvalid && m_axi_arready;
  wire  r_fire = m_axi_rvalid && m_axi_rready;
  wire  aw_fire = m_axi_awvalid && m_axi_awready;
  wire  w_fire = m_axi_wvalid && m_axi_wready;
  wire  b_fire = m_axi_bvalid && m_axi_bready;

  // RESET
  // A run from a random start can take its first edge before any falling
  // edge of rst_n, while the flops are still unreset, so the check waits for
  // the first reset edge that the flops see.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !(m_axi_arvalid || m_axi_awvalid ||
      m_axi_wvalid || m_axi_rready || m_axi_bready || (|rd_req_ready) || (|rd_valid) ||
      (|rd_done_valid) || (|wr_req_ready) || (|wr_done_valid) || glb_fill_req || glb_src_req));

  // AXI HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=>
      m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // BURST SHAPE
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arlen <= 8'd7 && m_axi_araddr[4:0] == 5'd0 &&
      ({1'b0, m_axi_araddr[11:0]} + {m_axi_arlen[3:0], 5'd0} + 13'd32) <= 13'd4096);

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awlen <= 8'd7 && m_axi_awaddr[4:0] == 5'd0 &&
      ({1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen[3:0], 5'd0} + 13'd32) <= 13'd4096);

  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 &&
      m_axi_arprot == 3'd0);

  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == 3'd0 && m_axi_awid <= 4'd1);

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == '1);

  // OUTSTANDING READS
  // A read ID is busy from its AR handshake to its last R beat.
  logic [15:0] rd_busy;
  logic [ 3:0] rd_len   [16];
  logic [ 3:0] rd_seen  [16];
  int          rd_count;
  int          wr_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy  <= '0;
      rd_count <= 0;
      wr_count <= 0;
      for (int i = 0; i < 16; i++) rd_seen[i] <= '0;
    end else begin
      if (ar_fire) begin
        rd_busy[m_axi_arid] <= 1'b1;
        rd_len[m_axi_arid]  <= m_axi_arlen[3:0];
      end
      if (r_fire) begin
        rd_seen[m_axi_rid] <= m_axi_rlast ? 4'd0 : rd_seen[m_axi_rid] + 4'd1;
        if (m_axi_rlast) rd_busy[m_axi_rid] <= 1'b0;
      end
      rd_count <= rd_count + int'(ar_fire) - int'(r_fire && m_axi_rlast);
      wr_count <= wr_count + int'(aw_fire) - int'(b_fire);
    end
  end

  a_rd_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !rd_busy[m_axi_arid]);

  a_r_id_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> rd_busy[m_axi_rid]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |->
      m_axi_rlast == (rd_seen[m_axi_rid] == rd_len[m_axi_rid]));

  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rd_count <= 16);

  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count <= 8 && wr_count >= 0);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> wr_count > 0);

  // CLIENT HANDSHAKES
  a_rd_valid_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_valid));

  a_rd_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_done_valid));

  a_wr_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_done_valid));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (|(rd_valid & ~rd_ready)) |=>
      rd_valid == $past(
      rd_valid
  ) && $stable(
      {rd_data, rd_resp, rd_last, rd_tag}
  ));

  a_rd_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (|(rd_done_valid & ~rd_done_ready)) |=>
      rd_done_valid == $past(
      rd_done_valid
  ) && $stable(
      rd_done
  ));

  a_wr_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (|(wr_done_valid & ~wr_done_ready)) |=>
      wr_done_valid == $past(
      wr_done_valid
  ) && $stable(
      wr_done
  ));

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n) glb_fill_req && !glb_fill_gnt |=>
      glb_fill_req && $stable(
      {glb_fill_addr, glb_fill_wdata}
  ));

  a_fill_write :
  assert property (@(posedge clk) disable iff (!rst_n) glb_fill_req |-> glb_fill_we);

  a_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n) glb_src_req && !glb_src_gnt |=>
      glb_src_req && $stable(
      glb_src_addr
  ));

  // Source reads granted in the last HSL_GLB_RD_LAT cycles
  logic [HSL_GLB_RD_LAT-1:0] src_grants_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_grants_q <= '0;
    end else begin
      src_grants_q <= {src_grants_q[HSL_GLB_RD_LAT-2:0], glb_src_req && glb_src_gnt};
    end
  end

  a_src_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      glb_src_rvalid == src_grants_q[HSL_GLB_RD_LAT-1]);

  a_prf_rd :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) |-> dma_prf_rd_beat == $past(
      r_fire, 2
  ));

  a_prf_wr :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> dma_prf_wr_beat == $past(
      w_fire
  ));

  // REQUEST CONTRACT
  // Byte counts are whole beats and never zero. A completion write is one beat.
  generate
    for (genvar c = 0; c < 4; c++) begin : g_rd_req
      a_rd_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid[c] && !rd_req_ready[c] |=>
          rd_req_valid[c] && $stable(
          rd_req[c*REQ_W+:REQ_W]
      ));

      a_rd_req_shape :
      assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid[c] |->
          rd_req[c*REQ_W+:5] == 5'd0 && rd_req[c*REQ_W+40+:5] == 5'd0 &&
          rd_req[c*REQ_W+40+:24] != 24'd0);
    end
    for (genvar c = 0; c < 2; c++) begin : g_wr_req
      a_wr_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid[c] && !wr_req_ready[c] |=>
          wr_req_valid[c] && $stable(
          wr_req[c*REQ_W+:REQ_W]
      ));

      a_wr_req_shape :
      assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid[c] |->
          wr_req[c*REQ_W+:5] == 5'd0 && wr_req[c*REQ_W+40+:5] == 5'd0 &&
          wr_req[c*REQ_W+40+:24] != 24'd0);
    end
  endgenerate

  a_inline_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid[0] |-> wr_req[40+:24] == 24'd32);

  // IN-ORDER DELIVERY
  // Each client sees its requests finish in the order they were accepted:
  // beats and rd_last for the data clients, done tags for the others.
  typedef struct {
    logic [3:0]  tag;
    logic [18:0] beats;
  } order_t;

  order_t        rd_order     [4] [$];
  order_t        wr_order     [2] [$];
  int            rd_beat_count[2];
  logic          rd_head_valid[2];
  logic   [ 3:0] rd_head_tag  [2];
  logic   [18:0] rd_head_beats[2];
  int            rd_head_next [2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (rd_order[c]) rd_order[c].delete();
      foreach (wr_order[c]) wr_order[c].delete();
      rd_beat_count[0] = 0;
      rd_beat_count[1] = 0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (rd_valid[c] && rd_ready[c]) begin
          a_rd_expected :
          assert (rd_order[c].size() != 0)
          else $error("hsl_dma: beat for read client %0d with no request", c);
          if (rd_order[c].size() != 0) begin
            rd_beat_count[c]++;
            a_rd_in_order :
            assert (rd_tag == rd_order[c][0].tag &&
                    rd_last == (rd_beat_count[c] == int'(rd_order[c][0].beats)))
            else $error("hsl_dma: read client %0d beat %0d out of order", c, rd_beat_count[c]);
            if (rd_last) begin
              void'(rd_order[c].pop_front());
              rd_beat_count[c] = 0;
            end
          end
        end
        if (rd_done_valid[c] && rd_done_ready[c]) begin
          a_rd_done_in_order :
          assert (rd_order[2+c].size() != 0 && rd_done[3:0] == rd_order[2+c][0].tag)
          else $error("hsl_dma: fill client %0d done out of order", 2 + c);
          if (rd_order[2+c].size() != 0) void'(rd_order[2+c].pop_front());
        end
        if (wr_done_valid[c] && wr_done_ready[c]) begin
          a_wr_done_in_order :
          assert (wr_order[c].size() != 0 && wr_done[3:0] == wr_order[c][0].tag)
          else $error("hsl_dma: write client %0d done out of order", c);
          if (wr_order[c].size() != 0) void'(wr_order[c].pop_front());
        end
      end
      for (int c = 0; c < 4; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c])
          rd_order[c].push_back('{rd_req[c*REQ_W+70+:4], rd_req[c*REQ_W+45+:19]});
      end
      for (int c = 0; c < 2; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c])
          wr_order[c].push_back('{wr_req[c*REQ_W+70+:4], wr_req[c*REQ_W+45+:19]});
      end
    end
    for (int c = 0; c < 2; c++) begin
      rd_head_valid[c] = rd_order[c].size() != 0;
      rd_head_tag[c]   = rd_head_valid[c] ? rd_order[c][0].tag : 4'd0;
      rd_head_beats[c] = rd_head_valid[c] ? rd_order[c][0].beats : 19'd0;
      rd_head_next[c]  = rd_beat_count[c] + 1;
    end
  end

  // The same order as concurrent properties, on the queue heads as they
  // stood before each edge.
  for (genvar c = 0; c < 2; c++) begin : g_rd_order
    a_rd_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[c] |-> rd_head_valid[c] && rd_tag == rd_head_tag[c] &&
        rd_last == (rd_head_next[c] == int'(rd_head_beats[c])));
  end

  // COVERAGE
  c_rd_interleave :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && !m_axi_rlast ##1
      r_fire && m_axi_rid != $past(
      m_axi_rid
  ));

  c_rd_full :
  cover property (@(posedge clk) disable iff (!rst_n) rd_count == 16);

  c_wr_full :
  cover property (@(posedge clk) disable iff (!rst_n) wr_count == 8);

  c_page_end :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire &&
      ({1'b0, m_axi_araddr[11:0]} + {m_axi_arlen[3:0], 5'd0} + 13'd32) == 13'd4096);

  c_rd_error :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && m_axi_rresp[1]);

  c_wr_error :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && m_axi_bresp[1]);

endmodule

// Invariants of the read engine.
module hsl_dma_rd_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] used_q,
    input logic       pend_q,
    input logic       out_in_ready,
    input logic       alloc,
    input logic       free,
    input logic       beat_valid_q,
    input logic [3:0] beat_slot_q,
    input logic [3:0] head_slot_q,
    input logic [3:0] alloc_slot_q,
    input logic       drain,
    input logic       bypass,
    input logic       drain_ram,
    input logic [6:0] rob_rd_addr,
    input logic [6:0] rob_wr_addr,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic [3:0] m_axi_rid,
    input logic [2:0] head_beat_q,
    input logic [3:0] head_pending_q,
    input logic       head_last_q,
    input logic [3:0] head_arrived,
    input logic [2:0] head_len
);

  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= 5'd16);

  a_used_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_q[3:0] == 4'(alloc_slot_q - head_slot_q));

  a_no_drain_empty :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> used_q != 5'd0);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_q |-> out_in_ready);

  a_beat_in_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_q |->
      used_q != 5'd0 && 4'(beat_slot_q - head_slot_q) < used_q);

  a_free_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) free && beat_valid_q |->
      beat_slot_q != head_slot_q);

  // HEAD STATE
  // The registered head state must match the slot counters and the table.
  a_head_pending :
  assert property (@(posedge clk) disable iff (!rst_n) used_q != 5'd0 |->
      {1'b0, head_pending_q} == {1'b0, head_arrived} - {2'b00, head_beat_q});

  a_head_last :
  assert property (@(posedge clk) disable iff (!rst_n) used_q != 5'd0 |->
      head_last_q == (head_beat_q == head_len));

  a_head_idle :
  assert property (@(posedge clk) disable iff (!rst_n) used_q == 5'd0 |->
      head_pending_q == 4'd0 && head_beat_q == 3'd0);

  // DRAIN SOURCES
  a_drain_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(bypass && drain_ram));

  a_drain_is_source :
  assert property (@(posedge clk) disable iff (!rst_n) drain == (bypass || drain_ram));

  a_bypass_head :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |->
      m_axi_rvalid && m_axi_rready && m_axi_rid == head_slot_q);

  a_bypass_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |=> !beat_valid_q);

  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) drain_ram && beat_valid_q |->
      rob_rd_addr != rob_wr_addr);

  c_alloc_on_free :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && free && used_q == 5'd16);

  c_free_alloc_next :
  cover property (@(posedge clk) disable iff (!rst_n) free && alloc && used_q == 5'd1);

  c_bypass_free_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) bypass && free && alloc);

  c_drain_ram_free :
  cover property (@(posedge clk) disable iff (!rst_n) drain_ram && free);

endmodule

// Invariants of the write engine.
module hsl_dma_wr_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] outstanding_q,
    input logic       glb_src_rvalid,
    input logic       prefetch_in_ready,
    input logic       b_fire,
    input logic       b_client,
    input logic [1:0] resp_out_valid,
    input logic       done_push,
    input logic       done_in_ready,
    input logic       w_push,
    input logic       beat_last,
    input logic       order_client
);

  a_outstanding_range :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= 4'd8);

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) glb_src_rvalid |-> prefetch_in_ready);

  a_b_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> resp_out_valid[b_client]);

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_in_ready);

  a_inline_single :
  assert property (@(posedge clk) disable iff (!rst_n) w_push && !order_client |-> beat_last);

endmodule

bind hsl_dma hsl_dma_chk u_hsl_dma_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_bid      (m_axi_bid),
    .m_axi_bresp    (m_axi_bresp),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rdata    (m_axi_rdata),
    .m_axi_rresp    (m_axi_rresp),
    .m_axi_rlast    (m_axi_rlast),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .rd_req_valid   (rd_req_valid),
    .rd_req_ready   (rd_req_ready),
    .rd_req         (rd_req),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rd_data        (rd_data),
    .rd_resp        (rd_resp),
    .rd_last        (rd_last),
    .rd_tag         (rd_tag),
    .rd_done_valid  (rd_done_valid),
    .rd_done_ready  (rd_done_ready),
    .rd_done        (rd_done),
    .wr_req_valid   (wr_req_valid),
    .wr_req_ready   (wr_req_ready),
    .wr_req         (wr_req),
    .wr_done_valid  (wr_done_valid),
    .wr_done_ready  (wr_done_ready),
    .wr_done        (wr_done),
    .glb_fill_req   (glb_fill_req),
    .glb_fill_we    (glb_fill_we),
    .glb_fill_addr  (glb_fill_addr),
    .glb_fill_wdata (glb_fill_wdata),
    .glb_fill_gnt   (glb_fill_gnt),
    .glb_src_req    (glb_src_req),
    .glb_src_addr   (glb_src_addr),
    .glb_src_gnt    (glb_src_gnt),
    .glb_src_rvalid (glb_src_rvalid),
    .dma_prf_rd_beat(dma_prf_rd_beat),
    .dma_prf_wr_beat(dma_prf_wr_beat)
);

bind hsl_dma_rd hsl_dma_rd_chk u_hsl_dma_rd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .used_q(used_q),
    .pend_q(pend_q),
    .out_in_ready(out_in_ready),
    .alloc(alloc),
    .free(free),
    .beat_valid_q(beat_valid_q),
    .beat_slot_q(beat_slot_q),
    .head_slot_q(head_slot_q),
    .alloc_slot_q(alloc_slot_q),
    .drain(drain),
    .bypass(bypass),
    .drain_ram(drain_ram),
    .rob_rd_addr(rob_rd_addr),
    .rob_wr_addr(rob_wr_addr),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .head_beat_q(head_beat_q),
    .head_pending_q(head_pending_q),
    .head_last_q(head_last_q),
    .head_arrived(arrived_q[head_slot_q]),
    // a burst allocated in the last cycle is still in the table's stage
    .head_len      ((stage_valid_q && stage_slot_q == head_slot_q) ? stage_len_q :
                    table_len_q[head_slot_q])
);

bind hsl_dma_wr hsl_dma_wr_chk u_hsl_dma_wr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .outstanding_q    (outstanding_q),
    .glb_src_rvalid   (glb_src_rvalid),
    .prefetch_in_ready(unused_prefetch_in_ready),
    .b_fire           (b_fire),
    .b_client         (b_client),
    .resp_out_valid   (unused_resp_out_valid),
    .done_push        (done_push),
    .done_in_ready    (done_in_ready),
    .w_push           (w_push),
    .beat_last        (beat_last),
    .order_client     (order_client)
);

// Proof harness for hsl_dma_rd: each data client gets its beats in request order.
module dma_rd_order (
    input wire           clk,
    input wire           rst_n,
    input wire [    3:0] rd_req_valid,
    input wire [4*90-1:0] rd_req,
    input wire [    1:0] rd_ready,
    input wire [    1:0] rd_done_ready,
    input wire           glb_fill_gnt,
    input wire           m_axi_arready,
    input wire           m_axi_rvalid,
    input wire [    3:0] m_axi_rid,
    input wire [    1:0] m_axi_rresp,
    input wire           watch_pick
);

  localparam integer REQ_W = 90;
  localparam integer ADDR_W = 40;
  localparam integer BYTES_LSB = 40;
  localparam integer TAG_LSB = 70;

  wire [     3:0] m_axi_arid;
  wire [    39:0] m_axi_araddr;
  wire [     7:0] m_axi_arlen;
  wire [     2:0] m_axi_arsize;
  wire [     1:0] m_axi_arburst;
  wire [     3:0] m_axi_arcache;
  wire [     2:0] m_axi_arprot;
  wire            m_axi_arvalid;
  wire            m_axi_rready;
  wire [     3:0] rd_req_ready;
  wire [     1:0] rd_valid;
  wire [   255:0] rd_data;
  wire [     1:0] rd_resp;
  wire            rd_last;
  wire [     3:0] rd_tag;
  wire [     1:0] rd_done_valid;
  wire [    11:0] rd_done;
  wire            glb_fill_req;
  wire            glb_fill_we;
  wire [    15:0] glb_fill_addr;
  wire [   255:0] glb_fill_wdata;
  wire            prf_beat;
  wire [     3:0] prf_class;
  reg  [   255:0] m_axi_rdata;
  reg             m_axi_rlast;

  hsl_dma_rd u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_req        (rd_req),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_data       (rd_data),
      .rd_resp       (rd_resp),
      .rd_last       (rd_last),
      .rd_tag        (rd_tag),
      .rd_done_valid (rd_done_valid),
      .rd_done_ready (rd_done_ready),
      .rd_done       (rd_done),
      .rd_kill       (3'b000),
      .glb_fill_req  (glb_fill_req),
      .glb_fill_we   (glb_fill_we),
      .glb_fill_addr (glb_fill_addr),
      .glb_fill_wdata(glb_fill_wdata),
      .glb_fill_gnt  (glb_fill_gnt),
      .prf_beat      (prf_beat),
      .prf_class     (prf_class)
  );

  // RESET ONCE
  reg started_q = 1'b0;
  reg live_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    live_q    <= started_q;
  end

  always @(*) begin
    assume (rst_n == started_q);
  end

  integer c;

  // CLIENT RULES
  // Requests are held until taken, 32 B aligned and, at this size, 1 to 8 beats.
  reg [     3:0] req_valid_q;
  reg [     3:0] req_ready_q;
  reg [4*90-1:0] req_q;

  always @(posedge clk) begin
    req_valid_q <= rd_req_valid;
    req_ready_q <= rd_req_ready;
    req_q       <= rd_req;
  end

  always @(*) begin
    for (c = 0; c < 4; c = c + 1) begin
      if (rd_req_valid[c]) begin
        assume (rd_req[c*REQ_W+0+:5] == 5'd0);
        assume (rd_req[c*REQ_W+BYTES_LSB+:5] == 5'd0);
        assume (rd_req[c*REQ_W+BYTES_LSB+5+:19] >= 19'd1);
        assume (rd_req[c*REQ_W+BYTES_LSB+5+:19] <= 19'd8);
      end
      if (live_q && req_valid_q[c] && !req_ready_q[c]) begin
        assume (rd_req_valid[c]);
        assume (rd_req[c*REQ_W+:REQ_W] == req_q[c*REQ_W+:REQ_W]);
      end
    end
  end

  // MEMORY
  // Each ID holds one burst. A beat carries its own byte address as data, and
  // beats of different IDs come back in any order.
  reg        id_busy_q [0:15];
  reg [39:0] id_addr_q [0:15];
  reg [ 2:0] id_len_q  [0:15];
  reg [ 2:0] id_sent_q [0:15];

  wire       ar_fire = m_axi_arvalid && m_axi_arready;
  wire       r_fire = m_axi_rvalid && m_axi_rready;

  always @(*) begin
    if (m_axi_rvalid) begin
      assume (id_busy_q[m_axi_rid]);
    end
    m_axi_rdata = {219'd0, id_addr_q[m_axi_rid] + {32'd0, id_sent_q[m_axi_rid], 5'd0}};
    m_axi_rlast = (id_sent_q[m_axi_rid] == id_len_q[m_axi_rid]);
  end

  always @(posedge clk) begin
    for (c = 0; c < 16; c = c + 1) begin
      if (!rst_n) begin
        id_busy_q[c] <= 1'b0;
      end else begin
        if (r_fire && m_axi_rid == c) begin
          if (m_axi_rlast) begin
            id_busy_q[c] <= 1'b0;
          end
          id_sent_q[c] <= id_sent_q[c] + 1'b1;
        end
        if (ar_fire && m_axi_arid == c) begin
          id_busy_q[c] <= 1'b1;
          id_addr_q[c] <= m_axi_araddr;
          id_len_q[c]  <= m_axi_arlen[2:0];
          id_sent_q[c] <= 3'd0;
        end
      end
    end
  end

  // SCOREBOARD
  // Beats owed to each data client, and one watched request of a data client
  // whose beats must arrive after those owed before it, at its own addresses.
  reg  [ 8:0] owed_q      [0:1];
  reg         watching_q;
  reg         watch_client_q;
  reg  [39:0] watch_addr_q;
  reg  [ 3:0] watch_tag_q;
  reg  [ 3:0] watch_beats_q;
  reg  [ 3:0] watch_next_q;
  reg  [ 8:0] watch_ahead_q;

  wire [ 1:0] take = rd_req_valid[1:0] & rd_req_ready[1:0];
  wire [ 1:0] beat = rd_valid & rd_ready;
  wire        pick0 = take[0] && watch_pick;
  wire        pick1 = take[1] && watch_pick && !pick0;
  wire [89:0] pick_req = pick0 ? rd_req[0+:REQ_W] : rd_req[REQ_W+:REQ_W];
  wire        watch_beat = watching_q && beat[watch_client_q];

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_q[0]  <= 9'd0;
      owed_q[1]  <= 9'd0;
      watching_q <= 1'b0;
    end else begin
      for (c = 0; c < 2; c = c + 1) begin
        owed_q[c] <= owed_q[c] - beat[c] +
            (take[c] ? {5'd0, rd_req[c*REQ_W+BYTES_LSB+5+:4]} : 9'd0);
      end
      if (watch_beat) begin
        if (watch_ahead_q != 9'd0) begin
          watch_ahead_q <= watch_ahead_q - 9'd1;
        end else begin
          watch_next_q <= watch_next_q + 4'd1;
          if (watch_next_q + 4'd1 == watch_beats_q) begin
            watching_q <= 1'b0;
          end
        end
      end
      if (!watching_q && (pick0 || pick1)) begin
        watching_q     <= 1'b1;
        watch_client_q <= pick1;
        watch_addr_q   <= pick_req[0+:ADDR_W];
        watch_tag_q    <= pick_req[TAG_LSB+:4];
        watch_beats_q  <= pick_req[BYTES_LSB+5+:4];
        watch_next_q   <= 4'd0;
        watch_ahead_q  <= owed_q[pick1] - beat[pick1];
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (live_q) begin
      if (ar_fire) begin
        assert (!id_busy_q[m_axi_arid]);
      end
      for (c = 0; c < 2; c = c + 1) begin
        if (rd_valid[c]) begin
          assert (owed_q[c] != 9'd0);
        end
      end
      assert (!(rd_valid[0] && rd_valid[1]));
      if (watch_beat && watch_ahead_q == 9'd0) begin
        assert (rd_data[39:0] == watch_addr_q + {31'd0, watch_next_q, 5'd0});
        assert (rd_tag == watch_tag_q);
        assert (rd_last == (watch_next_q + 4'd1 == watch_beats_q));
      end
    end
  end

endmodule

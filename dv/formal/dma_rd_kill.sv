// Proof harness for hsl_dma_rd: killed tile reads stay off the AR port and every client still gets its beats in order.
module dma_rd_kill (
    input wire            clk,
    input wire            rst_n,
    input wire [     3:0] rd_req_valid,
    input wire [4*90-1:0] rd_req,
    input wire [     1:0] rd_ready,
    input wire [     1:0] rd_done_ready,
    input wire [     2:0] rd_kill,
    input wire            glb_fill_gnt,
    input wire            m_axi_arready,
    input wire            m_axi_rvalid,
    input wire [     3:0] m_axi_rid,
    input wire [     1:0] m_axi_rresp,
    input wire            watch_pick
);

  localparam integer REQ_W = 90;
  localparam integer BYTES_LSB = 40;
  localparam integer CLASS_LSB = 64;
  localparam integer SLOT_LSB = 68;
  localparam integer TAG_LSB = 70;
  localparam integer GLB_LSB = 74;

  // Address label, above the page offset and clear of its carry
  localparam integer COUNT_LSB = 35;  // per-client request count
  localparam integer CLIENT_LSB = 33;
  localparam integer JSLOT_LSB = 31;
  localparam integer STOP_BIT = 30;  // held low
  localparam integer FILL_BIT = 14;  // fill client 2 or 3, in the buffer address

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
      .rd_kill       (rd_kill),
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
  integer k;

  // KILL
  // No assumption is made on rd_kill. The top raises a slot's kill for one
  // cycle on an ABORT write, or holds it from then until the job's result is
  // taken, and a free input takes in both. The engine must return every beat
  // in order whatever the kill does, so nothing narrower is needed.
  reg [3:0] kill_seen_q;  // as registered by the engine, slot 3 never killed

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_seen_q <= 4'd0;
    end else begin
      kill_seen_q <= {1'b0, rd_kill};
    end
  end

  // CLIENT RULES
  // Requests are held until taken, 32 B aligned and, at this size, 1 to 8
  // beats. The engine passes address bits above the page offset through
  // untouched, so each request carries its client, job slot and a count of
  // its client's requests there, and the AR port can be read back. Bit 30 is
  // held low so that the page carry of a split request stops below the
  // label. Fill requests mark their client in bit 14 of the buffer address,
  // with bit 13 low for the same reason.
  reg  [     3:0] req_valid_q;
  reg  [     3:0] req_ready_q;
  reg  [4*90-1:0] req_q;
  reg  [     4:0] req_count_q [0:3];
  wire [     3:0] take = rd_req_valid & rd_req_ready;

  always @(posedge clk) begin
    req_valid_q <= rd_req_valid;
    req_ready_q <= rd_req_ready;
    req_q       <= rd_req;
    for (c = 0; c < 4; c = c + 1) begin
      if (!rst_n) begin
        req_count_q[c] <= 5'd0;
      end else if (take[c]) begin
        req_count_q[c] <= req_count_q[c] + 5'd1;
      end
    end
  end

  always @(*) begin
    for (c = 0; c < 4; c = c + 1) begin
      if (rd_req_valid[c]) begin
        assume (rd_req[c*REQ_W+0+:5] == 5'd0);
        assume (rd_req[c*REQ_W+BYTES_LSB+:5] == 5'd0);
        assume (rd_req[c*REQ_W+BYTES_LSB+5+:19] >= 19'd1);
        assume (rd_req[c*REQ_W+BYTES_LSB+5+:19] <= 19'd8);
        assume (rd_req[c*REQ_W+COUNT_LSB+:5] == req_count_q[c]);
        assume (rd_req[c*REQ_W+CLIENT_LSB+:2] == c);
        assume (rd_req[c*REQ_W+JSLOT_LSB+:2] == rd_req[c*REQ_W+SLOT_LSB+:2]);
        assume (!rd_req[c*REQ_W+STOP_BIT]);
        if (c >= 2) begin
          assume (rd_req[c*REQ_W+GLB_LSB+FILL_BIT] == (c == 3));
          assume (!rd_req[c*REQ_W+GLB_LSB+FILL_BIT-1]);
        end
      end
      if (live_q && req_valid_q[c] && !req_ready_q[c]) begin
        assume (rd_req_valid[c]);
        assume (rd_req[c*REQ_W+:REQ_W] == req_q[c*REQ_W+:REQ_W]);
      end
    end
  end

  // MEMORY
  // Each ID holds one burst, and beats of different IDs come back in any
  // order. A beat carries a mark in bit 255, its response in bits 41:40 and
  // its own byte address, so it differs from every other beat and from the
  // zeros of a dropped burst.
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
    m_axi_rdata = {1'b1, 213'd0, m_axi_rresp,
                   id_addr_q[m_axi_rid] + {32'd0, id_sent_q[m_axi_rid], 5'd0}};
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

  // AR PORT
  reg        shown_q;  // AR on the port in the last cycle and not taken
  reg [ 3:0] shown_id_q;
  reg [39:0] shown_addr_q;
  reg [ 7:0] shown_len_q;

  wire [1:0] ar_client = m_axi_araddr[CLIENT_LSB+:2];
  wire [1:0] ar_jslot = m_axi_araddr[JSLOT_LSB+:2];
  wire       ar_tile = (ar_client == 2'd1) || (ar_client == 2'd2);

  always @(posedge clk) begin
    if (!rst_n) begin
      shown_q <= 1'b0;
    end else begin
      shown_q      <= m_axi_arvalid && !m_axi_arready;
      shown_id_q   <= m_axi_arid;
      shown_addr_q <= m_axi_araddr;
      shown_len_q  <= m_axi_arlen;
    end
  end

  // BEATS PER CLIENT
  // Fill beats share one port and are told apart by the buffer address.
  wire       fill_fire = glb_fill_req && glb_fill_gnt;
  wire       fill_client = glb_fill_addr[FILL_BIT];
  wire [3:0] beat = {fill_fire && fill_client, fill_fire && !fill_client, rd_valid & rd_ready};
  wire [1:0] done_fire = rd_done_valid & rd_done_ready;

  // SCOREBOARD
  // Beats and dones owed to each client, and one watched request whose
  // beats must arrive after those owed before it. Each beat is either the
  // memory's beat for its own address, from an AR that was shown, or zeros
  // with OKAY from a burst that was never shown, of a tile client whose job
  // slot was killed since the request was taken. A fill request's done
  // follows its last beat and carries the worst response of its beats.
  reg  [ 8:0] owed_q            [0:3];
  reg  [ 4:0] done_owed_q       [0:1];
  reg         watching_q;
  reg  [ 1:0] watch_client_q;
  reg  [39:0] watch_addr_q;
  reg  [ 3:0] watch_tag_q;
  reg  [ 3:0] watch_class_q;
  reg  [ 1:0] watch_jslot_q;
  reg  [14:0] watch_glb_q;
  reg  [ 3:0] watch_beats_q;
  reg  [ 3:0] watch_next_q;
  reg  [ 8:0] watch_ahead_q;
  reg  [ 4:0] watch_done_ahead_q;
  reg  [ 7:0] watch_shown_q;  // beats covered by an AR shown so far
  reg         watch_killed_q;
  reg  [ 1:0] watch_worst_q;

  wire [ 3:0] pick = take & {4{watch_pick}};
  reg  [ 1:0] pick_client;
  reg  [89:0] pick_req;
  reg  [ 7:0] ar_cover;
  reg  [ 7:0] shown_now;
  reg  [39:0] ar_offset;

  always @(*) begin
    pick_client = 2'd0;
    for (c = 3; c >= 0; c = c - 1) begin
      if (pick[c]) begin
        pick_client = c;
      end
    end
    pick_req = rd_req[pick_client*REQ_W+:REQ_W];
  end

  // Beats of the watched request under the AR now on the port
  always @(*) begin
    ar_offset = m_axi_araddr - watch_addr_q;
    ar_cover  = 8'd0;
    for (k = 0; k < 8; k = k + 1) begin
      if (k >= ar_offset[7:5] && k <= ar_offset[7:5] + m_axi_arlen[2:0]) begin
        ar_cover[k] = 1'b1;
      end
    end
    if (!(m_axi_arvalid && m_axi_araddr[39:STOP_BIT] == watch_addr_q[39:STOP_BIT])) begin
      ar_cover = 8'd0;
    end
    shown_now = watch_shown_q | ar_cover;
  end

  wire         watch_fill = watch_client_q[1];
  wire         watch_beat = watching_q && watch_ahead_q == 9'd0 && beat[watch_client_q] &&
      watch_next_q != watch_beats_q;
  wire         watch_done = watching_q && watch_fill && watch_done_ahead_q == 5'd0 &&
      done_fire[watch_client_q[0]];
  wire [255:0] out_data = watch_fill ? glb_fill_wdata : rd_data;
  wire         out_zero = (out_data == 256'd0);
  wire [ 39:0] out_addr = watch_addr_q + {31'd0, watch_next_q, 5'd0};
  wire [ 1:0]  out_resp = out_zero ? 2'b00 : out_data[41:40];
  wire [ 1:0]  worst_next = (out_resp > watch_worst_q) ? out_resp : watch_worst_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < 4; c = c + 1) begin
        owed_q[c] <= 9'd0;
      end
      done_owed_q[0] <= 5'd0;
      done_owed_q[1] <= 5'd0;
      watching_q     <= 1'b0;
    end else begin
      for (c = 0; c < 4; c = c + 1) begin
        owed_q[c] <= owed_q[c] - beat[c] +
            (take[c] ? {5'd0, rd_req[c*REQ_W+BYTES_LSB+5+:4]} : 9'd0);
      end
      for (c = 0; c < 2; c = c + 1) begin
        done_owed_q[c] <= done_owed_q[c] - done_fire[c] + take[2+c];
      end

      if (watching_q) begin
        watch_shown_q <= shown_now;
        if (kill_seen_q[watch_jslot_q]) begin
          watch_killed_q <= 1'b1;
        end
        if (watch_ahead_q != 9'd0 && beat[watch_client_q]) begin
          watch_ahead_q <= watch_ahead_q - 9'd1;
        end
        if (watch_done_ahead_q != 5'd0 && done_fire[watch_client_q[0]] && watch_fill) begin
          watch_done_ahead_q <= watch_done_ahead_q - 5'd1;
        end
        if (watch_beat) begin
          watch_next_q  <= watch_next_q + 4'd1;
          watch_worst_q <= worst_next;
          if (!watch_fill && watch_next_q + 4'd1 == watch_beats_q) begin
            watching_q <= 1'b0;
          end
        end
        if (watch_done) begin
          watching_q <= 1'b0;
        end
      end

      if (!watching_q && |pick) begin
        watching_q         <= 1'b1;
        watch_client_q     <= pick_client;
        watch_addr_q       <= pick_req[0+:40];
        watch_tag_q        <= pick_req[TAG_LSB+:4];
        watch_class_q      <= pick_req[CLASS_LSB+:4];
        watch_jslot_q      <= pick_req[SLOT_LSB+:2];
        watch_glb_q        <= pick_req[GLB_LSB+:15];
        watch_beats_q      <= pick_req[BYTES_LSB+5+:4];
        watch_next_q       <= 4'd0;
        watch_ahead_q      <= owed_q[pick_client] - beat[pick_client];
        watch_done_ahead_q <= done_owed_q[pick_client[0]] - done_fire[pick_client[0]];
        watch_shown_q      <= 8'd0;
        watch_killed_q     <= 1'b0;
        watch_worst_q      <= 2'b00;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (live_q) begin
      // AXI read channels
      if (shown_q) begin
        assert (m_axi_arvalid);
        assert (m_axi_arid == shown_id_q);
        assert (m_axi_araddr == shown_addr_q);
        assert (m_axi_arlen == shown_len_q);
      end
      if (ar_fire) begin
        assert (!id_busy_q[m_axi_arid]);
      end

      // A killed tile read that was not yet shown stays off the port
      if (m_axi_arvalid && ar_tile && kill_seen_q[ar_jslot]) begin
        assert (shown_q);
      end

      // No beat or done without a request
      for (c = 0; c < 4; c = c + 1) begin
        if (beat[c]) begin
          assert (owed_q[c] != 9'd0);
        end
      end
      for (c = 0; c < 2; c = c + 1) begin
        if (rd_done_valid[c]) begin
          assert (done_owed_q[c] != 5'd0);
        end
      end
      assert (!(rd_valid[0] && rd_valid[1]));
      assert (!(rd_done_valid[0] && rd_done_valid[1]));

      // Watched beat
      if (watch_beat) begin
        if (out_zero) begin
          assert (watch_client_q == 2'd1 || watch_client_q == 2'd2);
          assert (watch_killed_q || kill_seen_q[watch_jslot_q]);
          assert (!shown_now[watch_next_q[2:0]]);
        end else begin
          assert (out_data == {1'b1, 213'd0, out_data[41:40], out_addr});
        end
        if (watch_fill) begin
          assert (glb_fill_addr == {1'b0, watch_glb_q + {11'd0, watch_next_q}});
        end else begin
          assert (rd_tag == watch_tag_q);
          assert (rd_resp == out_resp);
          assert (rd_last == (watch_next_q + 4'd1 == watch_beats_q));
        end
      end

      // Watched done
      if (watch_done) begin
        assert (watch_next_q == watch_beats_q);
        assert (rd_done[3:0] == watch_tag_q);
        assert (rd_done[5:4] == watch_worst_q);
        assert (rd_done[9:6] == watch_class_q);
        assert (rd_done[11:10] == watch_jslot_q);
      end
    end
  end

endmodule

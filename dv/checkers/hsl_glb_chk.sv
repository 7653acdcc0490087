// Bound assertions for hsl_glb.
module hsl_glb_chk #(
    parameter int GLB_ROW_W = 10
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      6:0] req,
    input logic [      1:0] we,
    input logic [ 7*16-1:0] addr,
    input logic [3*256-1:0] wdata,
    input logic [      6:0] gnt,
    input logic [      5:0] rvalid,
    input logic [6*256-1:0] rdata,
    input logic             glb_prf_conflict
);

  `include "hsl_defs.vh"

  localparam int PORTS = 7;
  localparam int BANK_LSB = GLB_ROW_W;
  localparam int MAX_WAIT = PORTS - 1;
  localparam logic [PORTS-1:0] READS = HSL_GLB_PORT_READS;
  localparam logic [PORTS-1:0] WRITES = HSL_GLB_PORT_WRITES;

  // Place of a port among the ports of one direction
  function automatic int place(logic [PORTS-1:0] mask, int port);
    int n = 0;
    for (int q = 0; q < port; q++) n += int'(mask[q]);
    return n;
  endfunction

  // Write flag of every port, from its directions and its we bit
  logic [PORTS-1:0] writes;
  logic [PORTS-1:0] returned;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      if (READS[p] && WRITES[p]) writes[p] = we[place(READS & WRITES, p)];
      else writes[p] = WRITES[p];
      returned[p] = READS[p] ? rvalid[place(READS, p)] : 1'b0;
    end
  end

  function automatic logic [255:0] read_word(logic [6*256-1:0] words, int port);
    return words[place(READS, port)*256+:256];
  endfunction

  function automatic logic [255:0] write_word(logic [3*256-1:0] words, int port);
    return WRITES[port] ? words[place(WRITES, port)*256+:256] : '0;
  endfunction

  // Requests and addresses are passed in rather than read from the ports, so
  // that assertions see the sampled values and not those after the edge.
  function automatic logic [4:0] bank_of(logic [7*16-1:0] addresses, int port);
    return addresses[port*16+BANK_LSB+:5];
  endfunction

  function automatic logic [PORTS-1:0] bank_mates(logic [PORTS-1:0] requests,
                                                  logic [7*16-1:0] addresses, int port);
    logic [PORTS-1:0] mates;
    for (int q = 0; q < PORTS; q++) begin
      mates[q] = requests[q] && bank_of(addresses, q) == bank_of(addresses, port);
    end
    return mates;
  endfunction

  // READ GRANTS IN FLIGHT
  logic [HSL_GLB_RD_LAT-1:0][PORTS-1:0] read_grants_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_grants_q <= '0;
    end else begin
      read_grants_q <= {read_grants_q[HSL_GLB_RD_LAT-2:0], gnt & ~writes};
    end
  end

  // SHADOW BANKS
  // Every write grant updates the shadow, and every read grant queues the
  // shadow's word as it stands before the writes of its own cycle. The
  // buffer's contents are undefined after reset, so the shadow starts empty.
  logic [255:0] shadow[logic [15:0]];
  logic [256:0] expected[PORTS][$];  // known flag and word
  int unsigned reads_compared;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
      for (int p = 0; p < PORTS; p++) expected[p].delete();
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (returned[p]) begin
          logic [256:0] entry;
          a_read_expected :
          assert (expected[p].size() != 0)
          else $error("hsl_glb_chk: port %0d returned a word nobody asked for", p);
          if (expected[p].size() != 0) begin
            entry = expected[p].pop_front();
            if (entry[256]) begin
              a_read_matches_grant_order :
              assert (read_word(rdata, p) === entry[255:0])
              else
                $error(
                    "hsl_glb_chk: port %0d read %h, the shadow held %h at the grant",
                    p,
                    read_word(rdata, p)[31:0],
                    entry[31:0]
                );
              reads_compared++;
            end
          end
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        logic [15:0] word;
        word = addr[p*16+:16];
        if (gnt[p] && !writes[p]) begin
          expected[p].push_back(shadow.exists(word) ? {1'b1, shadow[word]} : '0);
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (gnt[p] && writes[p]) shadow[addr[p*16+:16]] = write_word(wdata, p);
      end
    end
  end

  final begin
    for (int p = 0; p < PORTS; p++) begin
      a_reads_returned :
      assert (expected[p].size() <= HSL_GLB_RD_LAT)
      else $error("hsl_glb_chk: port %0d ended with %0d reads unreturned", p, expected[p].size());
    end
  end

  // BOUNDED WAIT STATE
  // Grants of the same bank to other ports while a request waits.
  logic [PORTS-1:0][3:0] waited;

  // GRANTS
  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);

  a_rvalid_after_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n) returned == read_grants_q[HSL_GLB_RD_LAT-1]);

  a_conflict_flag :
  assert property (@(posedge clk) disable iff (!rst_n) glb_prf_conflict == |(req & ~gnt));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({gnt, rvalid}));

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_address_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[p] |-> addr[p*16+BANK_LSB+5+:(16-BANK_LSB-5)] == '0);

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n) req[p] && !gnt[p] |=> req[p] && $stable(
        writes[p]
    ) && $stable(
        addr[p*16+:16]
    ) && $stable(
        write_word(wdata, p)
    ));

    for (genvar q = p + 1; q < PORTS; q++) begin : g_pair
      a_one_grant_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n) gnt[p] && gnt[q] |-> bank_of(
          addr, p
      ) != bank_of(
          addr, q
      ));
    end

    // A bank serves one of its requesters every cycle.
    a_bank_busy_when_asked :
    assert property (@(posedge clk) disable iff (!rst_n) req[p] && !gnt[p] |-> (gnt & bank_mates(
        req, addr, p
    )) != '0);

    c_wait_full :
    cover property (@(posedge clk) disable iff (!rst_n) req[p] && waited[p] == MAX_WAIT);
  end

  // BOUNDED WAIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (!req[p] || gnt[p]) begin
          waited[p] <= '0;
        end else if ((gnt & bank_mates(req, addr, p)) != '0) begin
          waited[p] <= waited[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_wait
    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) req[p] |-> waited[p] <= MAX_WAIT);
  end

endmodule

bind hsl_glb hsl_glb_chk #(
    .GLB_ROW_W(GLB_ROW_W)
) u_hsl_glb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .req             (req),
    .we              (we),
    .addr            (addr),
    .wdata           (wdata),
    .gnt             (gnt),
    .rvalid          (rvalid),
    .rdata           (rdata),
    .glb_prf_conflict(glb_prf_conflict)
);

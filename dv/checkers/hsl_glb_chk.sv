// Bound assertions for hsl_glb.
module hsl_glb_chk #(
    parameter int GLB_ROW_W = 10
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      6:0] req,
    input logic [      6:0] we,
    input logic [ 7*16-1:0] addr,
    input logic [7*256-1:0] wdata,
    input logic [      6:0] gnt,
    input logic [      6:0] rvalid,
    input logic             glb_prf_conflict
);

  localparam int PORTS = 7;
  localparam int BANK_LSB = GLB_ROW_W;
  localparam int MAX_WAIT = PORTS - 1;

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

  // BOUNDED WAIT STATE
  // Grants of the same bank to other ports while a request waits.
  logic [PORTS-1:0][3:0] waited;

  // GRANTS
  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);

  a_rvalid_after_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rvalid == $past(gnt & ~we));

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
        we[p]
    ) && $stable(
        addr[p*16+:16]
    ) && $stable(
        wdata[p*256+:256]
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
    .glb_prf_conflict(glb_prf_conflict)
);

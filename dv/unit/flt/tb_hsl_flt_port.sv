// Grant order of the filter's buffer port against a least-recently-served reference.
`timescale 1ns / 1ps

module tb_hsl_flt_port #(
    parameter int N = 12,
    parameter int CYCLES = 30000
);

  `include "hsl_defs.vh"

  localparam int NEVER = -1;
  localparam int CLIENT_LSB = HSL_GLB_ADDR_W - 4;  // client number in the top address bits

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [N-1:0] client_req = '0;
  logic [N-1:0] client_we = '0;
  logic [N*HSL_GLB_ADDR_W-1:0] client_addr = '0;
  logic [N*HSL_DATA_W-1:0] client_wdata = '0;
  logic [N-1:0] client_gnt;
  logic [N-1:0] client_rvalid;
  logic glb_req;
  logic glb_we;
  logic [HSL_GLB_ADDR_W-1:0] glb_addr;
  logic [HSL_DATA_W-1:0] glb_wdata;
  logic glb_gnt = 1'b0;
  logic glb_rvalid = 1'b0;

  hsl_flt_port #(
      .N(N)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .client_req   (client_req),
      .client_we    (client_we),
      .client_addr  (client_addr),
      .client_wdata (client_wdata),
      .client_gnt   (client_gnt),
      .client_rvalid(client_rvalid),
      .glb_req      (glb_req),
      .glb_we       (glb_we),
      .glb_addr     (glb_addr),
      .glb_wdata    (glb_wdata),
      .glb_gnt      (glb_gnt),
      .glb_rvalid   (glb_rvalid)
  );

  // CLIENT REQUESTS
  bit pending[N];
  bit pending_we[N];
  bit [HSL_GLB_ADDR_W-1:0] pending_addr[N];
  bit [HSL_DATA_W-1:0] pending_wdata[N];
  int pending_since[N];
  int others_picked[N];  // picks of other clients since the request was raised
  int granted_cycle[N];

  // REFERENCE PORT
  bit ref_valid;
  int ref_owner;
  bit ref_choice[N];  // clients the pick may have gone to, several only on a tie
  bit ref_open;  // the register's owner is known only once its payload shows
  int last_served[N];
  int rvalid_due[int];  // cycle -> client whose read returns then

  // LOAD AND TALLIES
  int request_pct = 60;
  int grant_pct = 70;
  int cycle;
  int errors;
  int checks;
  int picks;
  int tie_picks;
  int refusals;
  int reads;
  int writes;
  int back_to_back;
  int max_wait;
  int max_others;
  int served[N];

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("mismatch at cycle %0d: %s", cycle, what);
  endfunction

  function automatic void expect_equal(longint got, longint expected, string what);
    checks++;
    if (got != expected) fail($sformatf("%s is %0d, expected %0d", what, got, expected));
  endfunction

  function automatic bit [HSL_DATA_W-1:0] random_word();
    bit [HSL_DATA_W-1:0] value;
    for (int n = 0; n < HSL_DATA_W / 32; n++) value[n*32+:32] = $urandom();
    return value;
  endfunction

  function automatic int client_of(bit [HSL_GLB_ADDR_W-1:0] addr);
    return int'(addr[HSL_GLB_ADDR_W-1:CLIENT_LSB]);
  endfunction

  // Least recently served among the eligible clients. Clients never served tie.
  function automatic void pick(bit eligible[N]);
    int oldest = 0;
    bit any = 0;
    for (int c = 0; c < N; c++) begin
      ref_choice[c] = 0;
      if (!eligible[c]) continue;
      if (!any || last_served[c] < oldest) oldest = last_served[c];
      any = 1;
    end
    ref_valid = any;
    ref_open = any;
    if (!any) return;
    for (int c = 0; c < N; c++) ref_choice[c] = eligible[c] && last_served[c] == oldest;
  endfunction

  // The owner of a new register entry is read from its address, which names the client,
  // and must be one of the reference's choices.
  function automatic void resolve_owner();
    int owner = client_of(glb_addr);
    int choices = 0;
    foreach (ref_choice[c]) choices += ref_choice[c];
    ref_open = 0;
    if (owner >= N || !ref_choice[owner]) begin
      string list = "";
      foreach (ref_choice[c]) if (ref_choice[c]) list = {list, $sformatf(" %0d", c)};
      fail($sformatf("registered client %0d, least recently served:%s", owner, list));
      if (owner >= N) owner = 0;
    end
    if (choices > 1) tie_picks++;
    ref_owner = owner;
    last_served[owner] = cycle;
    picks++;
    foreach (pending[c]) if (pending[c] && c != owner) others_picked[c]++;
  endfunction

  // Checks the cycle that ends at this edge and moves the reference on.
  function automatic void check_cycle();
    bit eligible[N];
    bit [N-1:0] expected_gnt = '0;
    bit [N-1:0] expected_rvalid = '0;

    // register and payload
    expect_equal(glb_req, ref_valid, "glb_req");
    if (ref_valid && glb_req) begin
      if (ref_open) resolve_owner();
      expect_equal(glb_we, pending_we[ref_owner], $sformatf("glb_we of client %0d", ref_owner));
      checks++;
      if (glb_addr !== pending_addr[ref_owner] || glb_wdata !== pending_wdata[ref_owner])
        fail($sformatf("payload of client %0d", ref_owner));
    end

    // grants and returned reads
    if (ref_valid && glb_gnt) expected_gnt[ref_owner] = 1'b1;
    if (rvalid_due.exists(cycle)) expected_rvalid[rvalid_due[cycle]] = 1'b1;
    expect_equal(client_gnt, expected_gnt, "client_gnt");
    expect_equal(client_rvalid, expected_rvalid, "client_rvalid");
    if (rvalid_due.exists(cycle)) rvalid_due.delete(cycle);

    // a grant completes the client's request
    if (ref_valid && glb_gnt) begin
      int owner = ref_owner;
      if (!pending[owner]) fail($sformatf("client %0d granted with no request", owner));
      if (pending_we[owner]) writes++;
      else begin
        reads++;
        rvalid_due[cycle+HSL_GLB_RD_LAT] = owner;
      end
      if (cycle - pending_since[owner] > max_wait) max_wait = cycle - pending_since[owner];
      if (others_picked[owner] > max_others) max_others = others_picked[owner];
      served[owner]++;
      granted_cycle[owner] = cycle;
      pending[owner] = 0;
    end
    if (ref_valid && !glb_gnt) refusals++;

    // next register entry: every waiting client but the one the register still holds
    if (!ref_valid || glb_gnt) begin
      for (int c = 0; c < N; c++) eligible[c] = client_req[c] && !(ref_valid && c == ref_owner);
      pick(eligible);
    end

    // a request waits at most one access of each other client that asks
    foreach (pending[c])
    if (pending[c] && others_picked[c] > N - 1)
      fail($sformatf("client %0d waited past %0d picks of others", c, others_picked[c]));
  endfunction

  // New requests after the edge. A granted client may ask again at once.
  function automatic void drive_clients();
    for (int c = 0; c < N; c++) begin
      if (!pending[c] && $urandom_range(99) < request_pct) begin
        bit [HSL_GLB_ADDR_W-1:0] addr = HSL_GLB_ADDR_W'($urandom());
        addr[HSL_GLB_ADDR_W-1:CLIENT_LSB] = 4'(c);
        if (granted_cycle[c] == cycle) back_to_back++;
        pending[c] = 1;
        pending_we[c] = $urandom_range(1);
        pending_addr[c] = addr;
        pending_wdata[c] = random_word();
        pending_since[c] = cycle;
        others_picked[c] = 0;
      end
      client_req[c] = pending[c];
      client_we[c] = pending[c] ? pending_we[c] : 1'($urandom_range(1));
      client_addr[c*HSL_GLB_ADDR_W+:HSL_GLB_ADDR_W] = pending[c] ? pending_addr[c] :
          HSL_GLB_ADDR_W'($urandom());
      client_wdata[c*HSL_DATA_W+:HSL_DATA_W] = pending[c] ? pending_wdata[c] : random_word();
    end
  endfunction

  // Load phases: bursts where every client asks, quiet stretches and a buffer that refuses
  // most grants.
  function automatic void set_load();
    case ((cycle / 1500) % 4)
      0: begin
        request_pct = 90;
        grant_pct   = 95;
      end
      1: begin
        request_pct = 25;
        grant_pct   = 80;
      end
      2: begin
        request_pct = 70;
        grant_pct   = 30;
      end
      default: begin
        request_pct = 100;
        grant_pct   = 100;
      end
    endcase
  endfunction

  // CLOCKED TESTBENCH
  initial begin
    foreach (last_served[c]) begin
      last_served[c] = NEVER;
      granted_cycle[c] = NEVER;
    end
    repeat (4) @(posedge clk);
    #1;
    expect_equal(glb_req, 0, "glb_req in reset");
    expect_equal(client_gnt, 0, "client_gnt in reset");
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      check_cycle();
      #1;
      set_load();
      drive_clients();
      glb_rvalid = rvalid_due.exists(cycle + 1);
      glb_gnt = glb_req && ($urandom_range(99) < grant_pct);
    end

    // coverage of the run
    foreach (served[c]) if (served[c] == 0) fail($sformatf("client %0d never served", c));
    if (refusals == 0) fail("the buffer never refused a grant");
    if (reads == 0 || writes == 0) fail("reads or writes missing");
    if (back_to_back == 0) fail("no client asked again in the cycle after its grant");
    if (max_others < N - 1) fail($sformatf("no request waited for every other client (%0d)", max_others));
    $display("tb_hsl_flt_port: N %0d, %0d picks (%0d on a tie of clients never served), %0d reads, %0d writes",
             N, picks, tie_picks, reads, writes);
    $display("tb_hsl_flt_port: %0d refused cycles, %0d back-to-back requests, longest wait %0d cycles, most picks of others %0d",
             refusals, back_to_back, max_wait, max_others);
    $display("tb_hsl_flt_port: %0d checks, %0d mismatches", checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d mismatches", errors);
    $finish;
  end

endmodule

// Shares buffer port 6 among the filter's clients, holding a request until its grant.
module hsl_flt_port #(
    parameter integer N = 11
) (
    clk,
    rst_n,
    client_req,
    client_we,
    client_addr,
    client_wdata,
    client_gnt,
    client_rvalid,
    glb_req,
    glb_we,
    glb_addr,
    glb_wdata,
    glb_gnt,
    glb_rvalid
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;

  // CLIENTS
  input wire [N-1:0] client_req;
  input wire [N-1:0] client_we;
  input wire [N*HSL_GLB_ADDR_W-1:0] client_addr;
  input wire [N*HSL_DATA_W-1:0] client_wdata;
  output wire [N-1:0] client_gnt;
  output wire [N-1:0] client_rvalid;

  // BUFFER PORT
  output reg glb_req;
  output reg glb_we;
  output reg [HSL_GLB_ADDR_W-1:0] glb_addr;
  output reg [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;

  // REQUEST REGISTER
  // The winner is registered before it goes to the buffer, so the filter's
  // arbiter and the bank arbiter never fall in one cycle. A client keeps its
  // request until its grant, which comes at least one cycle after the request.
  reg  [N-1:0] owner_q;
  wire [N-1:0] arb_req;
  wire [N-1:0] arb_grant;
  wire         load;
  wire         issue;

  assign arb_req = client_req & ~(owner_q &{N{glb_req}});
  assign load = !glb_req || glb_gnt;
  assign issue = glb_req && glb_gnt;

  hsl_arb_age #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .advance(load && (arb_req != {N{1'b0}})),
      .grant  (arb_grant)
  );

  // SELECTED REQUEST
  reg                          pick_we;
  reg     [HSL_GLB_ADDR_W-1:0] pick_addr;
  reg     [    HSL_DATA_W-1:0] pick_wdata;
  integer                      i;

  always @(*) begin
    pick_we    = 1'b0;
    pick_addr  = {HSL_GLB_ADDR_W{1'b0}};
    pick_wdata = {HSL_DATA_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (arb_grant[i]) begin
        pick_we    = client_we[i];
        pick_addr  = client_addr[i*HSL_GLB_ADDR_W+:HSL_GLB_ADDR_W];
        pick_wdata = client_wdata[i*HSL_DATA_W+:HSL_DATA_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_req <= 1'b0;
      glb_we  <= 1'b0;
      owner_q <= {N{1'b0}};
    end else if (load) begin
      glb_req <= (arb_req != {N{1'b0}});
      glb_we  <= pick_we;
      owner_q <= arb_grant;
    end
  end

  // READ OWNERS
  // The owner of every granted read travels with it to the return.
  localparam integer LAT = HSL_GLB_RD_LAT;

  reg [LAT*N-1:0] read_owner_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_owner_q <= {(LAT * N) {1'b0}};
    end else begin
      read_owner_q <= {read_owner_q[(LAT-1)*N-1:0], (issue && !glb_we) ? owner_q : {N{1'b0}}};
    end
  end

  always @(posedge clk) begin
    if (load) begin
      glb_addr  <= pick_addr;
      glb_wdata <= pick_wdata;
    end
  end

  assign client_gnt    = owner_q & {N{issue}};
  assign client_rvalid = read_owner_q[(LAT-1)*N+:N] & {N{glb_rvalid}};

endmodule

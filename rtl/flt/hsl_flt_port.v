// Shares buffer port 6 among the filter's clients, holding a request until its grant.
module hsl_flt_port #(
    parameter integer N = 11
) (
    input wire clk,
    input wire rst_n,

    // CLIENTS
    input  wire [    N-1:0] client_req,
    input  wire [    N-1:0] client_we,
    input  wire [ N*16-1:0] client_addr,
    input  wire [N*256-1:0] client_wdata,
    output wire [    N-1:0] client_gnt,
    output wire [    N-1:0] client_rvalid,

    // BUFFER PORT
    output reg          glb_req,
    output reg          glb_we,
    output reg  [ 15:0] glb_addr,
    output reg  [255:0] glb_wdata,
    input  wire         glb_gnt,
    input  wire         glb_rvalid
);

  `include "hsl_defs.vh"

  reg          lock_q;
  reg  [N-1:0] owner_q;
  reg  [N-1:0] read_owner_q;
  wire [N-1:0] arb_req;
  wire [N-1:0] arb_grant;
  wire [N-1:0] select;

  // A request stays with its client until the buffer grants it.
  assign arb_req = lock_q ? owner_q : client_req;
  assign select  = lock_q ? owner_q : arb_grant;

  hsl_arb_age #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .advance(glb_gnt),
      .grant  (arb_grant)
  );

  // SELECTED REQUEST
  integer i;

  always @(*) begin
    glb_req   = 1'b0;
    glb_we    = 1'b0;
    glb_addr  = {HSL_GLB_ADDR_W{1'b0}};
    glb_wdata = {HSL_DATA_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (select[i] && client_req[i]) begin
        glb_req   = 1'b1;
        glb_we    = client_we[i];
        glb_addr  = client_addr[i*HSL_GLB_ADDR_W+:HSL_GLB_ADDR_W];
        glb_wdata = client_wdata[i*HSL_DATA_W+:HSL_DATA_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q       <= 1'b0;
      owner_q      <= {N{1'b0}};
      read_owner_q <= {N{1'b0}};
    end else begin
      lock_q       <= glb_req && !glb_gnt;
      owner_q      <= select;
      read_owner_q <= (glb_gnt && !glb_we) ? select : {N{1'b0}};
    end
  end

  assign client_gnt    = select & client_req & {N{glb_gnt}};
  assign client_rvalid = read_owner_q & {N{glb_rvalid}};

endmodule

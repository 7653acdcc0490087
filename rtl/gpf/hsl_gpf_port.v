// Arc cache shared by the path finder's requesters, and buffer port 3 shared by record writes, fills and chain reads.
module hsl_gpf_port (
    clk,
    rst_n,
    invalidate,
    main_valid,
    main_addr,
    main_ready,
    bubble_phase,
    bubble_valid,
    bubble_addr,
    bubble_ready,
    search_valid,
    search_addr,
    search_ready,
    rec_busy,
    rec_valid,
    rec_addr,
    rec_ready,
    resp_valid,
    resp_data,
    rec_glb_req,
    rec_glb_addr,
    rec_glb_wdata,
    rec_glb_gnt,
    chain_valid,
    chain_addr,
    chain_gnt,
    chain_rvalid,
    cache_glb_req,
    glb_req,
    glb_we,
    glb_addr,
    glb_wdata,
    glb_gnt,
    glb_rvalid,
    glb_rdata
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire invalidate;

  // CACHE REQUESTERS
  input wire main_valid;
  input wire [HSL_GLB_ADDR_W-1:0] main_addr;
  output wire main_ready;
  input wire bubble_phase;
  input wire bubble_valid;
  input wire [HSL_GLB_ADDR_W-1:0] bubble_addr;
  output wire bubble_ready;
  input wire search_valid;
  input wire [HSL_GLB_ADDR_W-1:0] search_addr;
  output wire search_ready;
  input wire rec_busy;
  input wire rec_valid;
  input wire [HSL_GLB_ADDR_W-1:0] rec_addr;
  output wire rec_ready;

  // CACHE DATA (to whichever requester waits)
  output wire resp_valid;
  output wire [HSL_DATA_W-1:0] resp_data;

  // RECORD WRITES
  input wire rec_glb_req;
  input wire [HSL_GLB_ADDR_W-1:0] rec_glb_addr;
  input wire [HSL_DATA_W-1:0] rec_glb_wdata;
  output wire rec_glb_gnt;
  output wire cache_glb_req;

  // CHAIN TABLE READS
  input wire chain_valid;
  input wire [HSL_GLB_ADDR_W-1:0] chain_addr;
  output wire chain_gnt;
  output wire chain_rvalid;

  // BUFFER PORT
  output wire glb_req;
  output wire glb_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  // BUFFER PORT OWNERS
  localparam [1:0] PICK_REC = 2'd0;
  localparam [1:0] PICK_FILL = 2'd1;
  localparam [1:0] PICK_CHAIN = 2'd2;

  // CACHE REQUEST SELECT
  // The search goes first, so the record of its last path never holds up
  // the pops that follow it. A record request the cache has not taken yet
  // keeps the port, so no offered request is withdrawn.
  reg         rec_held_q;
  wire        search_pick;
  wire        rec_pick;
  wire        bubble_pick;
  wire        cache_req_valid;
  wire [15:0] cache_req_addr;
  wire        cache_req_ready;

  assign search_pick = search_valid && !rec_held_q;
  assign rec_pick = !search_pick && rec_busy;
  assign bubble_pick = !search_pick && !rec_busy && bubble_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_held_q <= 1'b0;
    end else begin
      rec_held_q <= rec_pick && rec_valid && !cache_req_ready;
    end
  end

  assign cache_req_valid = search_pick ? 1'b1 : rec_pick ? rec_valid :
      bubble_pick ? bubble_valid : main_valid;
  assign cache_req_addr = search_pick ? search_addr : rec_pick ? rec_addr :
      bubble_pick ? bubble_addr : main_addr;
  assign search_ready = cache_req_ready && search_pick;
  assign rec_ready = cache_req_ready && rec_pick;
  assign bubble_ready = cache_req_ready && bubble_pick;
  assign main_ready = cache_req_ready && !search_pick && !rec_busy && !bubble_phase;

  // ARC CACHE
  wire        fill_req;
  wire [15:0] fill_addr;
  wire        fill_rvalid;
  wire        glb_pick_rec;
  wire [ 1:0] glb_pick;

  hsl_gpf_cache #(
      .LINES(256)
  ) u_cache (
      .clk       (clk),
      .rst_n     (rst_n),
      .invalidate(invalidate),
      .req_valid (cache_req_valid),
      .req_ready (cache_req_ready),
      .req_addr  (cache_req_addr),
      .resp_valid(resp_valid),
      .resp_data (resp_data),
      .glb_req   (fill_req),
      .glb_addr  (fill_addr),
      .glb_gnt   (glb_gnt && (glb_pick == PICK_FILL)),
      .glb_rvalid(fill_rvalid),
      .glb_rdata (glb_rdata)
  );

  // BUFFER PORT
  // A record write and a cache fill can meet because the search runs during
  // a record. The write goes first, then the fill, then a chain read, and a
  // request not yet granted keeps the port.
  reg       glb_held_q;
  reg [1:0] glb_held_pick_q;

  assign glb_pick = glb_held_q ? glb_held_pick_q : rec_glb_req ? PICK_REC :
      fill_req ? PICK_FILL : PICK_CHAIN;
  assign glb_pick_rec = (glb_pick == PICK_REC);
  assign glb_req = (glb_pick == PICK_REC) ? rec_glb_req :
      (glb_pick == PICK_FILL) ? fill_req : chain_valid;
  assign glb_we = glb_pick_rec;
  assign glb_addr = (glb_pick == PICK_REC) ? rec_glb_addr :
      (glb_pick == PICK_FILL) ? fill_addr : chain_addr;
  assign glb_wdata = rec_glb_wdata;
  assign rec_glb_gnt = glb_gnt && glb_pick_rec;
  assign chain_gnt = glb_gnt && (glb_pick == PICK_CHAIN);
  assign cache_glb_req = fill_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_held_q      <= 1'b0;
      glb_held_pick_q <= PICK_REC;
    end else begin
      glb_held_q      <= glb_req && !glb_gnt;
      glb_held_pick_q <= glb_pick;
    end
  end

  // READ OWNERS
  // One stage per cycle of read latency, so the last stage names the owner
  // of the word returning in this cycle. A word with no owner (a read in
  // flight at reset) is dropped.
  reg [HSL_GLB_RD_LAT-1:0] owner_fill_q;
  reg [HSL_GLB_RD_LAT-1:0] owner_chain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_fill_q  <= {HSL_GLB_RD_LAT{1'b0}};
      owner_chain_q <= {HSL_GLB_RD_LAT{1'b0}};
    end else begin
      owner_fill_q  <= {owner_fill_q[HSL_GLB_RD_LAT-2:0], glb_gnt && (glb_pick == PICK_FILL)};
      owner_chain_q <= {owner_chain_q[HSL_GLB_RD_LAT-2:0], chain_gnt};
    end
  end

  assign fill_rvalid  = glb_rvalid && owner_fill_q[HSL_GLB_RD_LAT-1];
  assign chain_rvalid = glb_rvalid && owner_chain_q[HSL_GLB_RD_LAT-1];

endmodule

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
    hint_flush,
    hint_valid,
    hint_first,
    hint_second,
    pair_hint_valid,
    pair_hint_addr,
    vertex_base,
    edge_base,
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
  `include "hsl_formats.vh"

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

  // ADJACENCY HINTS
  input wire hint_flush;
  input wire [1:0] hint_valid;
  input wire [HSL_VERTEX_W-1:0] hint_first;
  input wire [HSL_VERTEX_W-1:0] hint_second;
  input wire pair_hint_valid;  // bubble index word of the next lookup
  input wire [HSL_GLB_ADDR_W-1:0] pair_hint_addr;
  input wire [HSL_GLB_ADDR_W-1:0] vertex_base;
  input wire [HSL_GLB_ADDR_W-1:0] edge_base;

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
  localparam [1:0] PICK_PREFETCH = 2'd3;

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
  wire        probe_valid;
  wire        probe_ready;
  wire [15:0] probe_addr;
  wire        probe_want;
  wire [ 1:0] probe_tag;
  wire        probe_resp_valid;
  wire [ 1:0] probe_resp_tag;
  wire        prefetch_req;
  wire [15:0] prefetch_addr;
  wire        prefetch_rvalid;
  wire        glb_pick_rec;
  wire [ 1:0] glb_pick;

  hsl_gpf_cache #(
      .LINES(256)
  ) u_cache (
      .clk                (clk),
      .rst_n              (rst_n),
      .invalidate         (invalidate),
      .req_valid          (cache_req_valid),
      .req_ready          (cache_req_ready),
      .req_addr           (cache_req_addr),
      .resp_valid         (resp_valid),
      .resp_data          (resp_data),
      .glb_req            (fill_req),
      .glb_addr           (fill_addr),
      .glb_gnt            (glb_gnt && (glb_pick == PICK_FILL)),
      .glb_rvalid         (fill_rvalid),
      .glb_rdata          (glb_rdata),
      .probe_flush        (hint_flush),
      .probe_valid        (probe_valid),
      .probe_ready        (probe_ready),
      .probe_addr         (probe_addr),
      .probe_want         (probe_want),
      .probe_tag          (probe_tag),
      .probe_resp_valid   (probe_resp_valid),
      .probe_resp_tag     (probe_resp_tag),
      .prefetch_glb_req   (prefetch_req),
      .prefetch_glb_addr  (prefetch_addr),
      .prefetch_glb_gnt   (glb_gnt && (glb_pick == PICK_PREFETCH)),
      .prefetch_glb_rvalid(prefetch_rvalid)
  );

  // ADJACENCY PREFETCH
  // A new vertex at the heap's root or level 1 is probed for its vertex
  // entry, and the entry that comes back is probed for the first two words
  // of its edge list. Edge probes go first, because their pop is closer. The
  // bubble index word of a pair is probed while its gap rule is worked out.
  reg [HSL_VERTEX_W-1:0] probed_q[0:1];
  reg [1:0] probed_valid_q;
  reg [1:0] edge_pending_q;
  reg [HSL_GLB_ADDR_W-1:0] edge_addr_q[0:1];
  wire [1:0] hint_new;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_VX_W-1:0] probe_entry;  // edge start and degree only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] probe_edge_first;
  wire [7:0] probe_degree;
  wire [8:0] probe_edge_span;
  wire edge_pick;
  wire vertex_pick;
  wire [HSL_VERTEX_W-1:0] vertex_probe;

  assign hint_new[0] = hint_valid[0] &&
      !(probed_valid_q[0] && (probed_q[0] == hint_first)) &&
      !(probed_valid_q[1] && (probed_q[1] == hint_first));
  assign hint_new[1] = hint_valid[1] &&
      !(probed_valid_q[0] && (probed_q[0] == hint_second)) &&
      !(probed_valid_q[1] && (probed_q[1] == hint_second));
  assign edge_pick = |edge_pending_q;
  assign vertex_pick = !edge_pick && (|hint_new);
  assign vertex_probe = hint_new[0] ? hint_first : hint_second;

  assign probe_valid = edge_pick || vertex_pick || pair_hint_valid;
  assign probe_addr = edge_pick ? (edge_pending_q[0] ? edge_addr_q[0] : edge_addr_q[1]) :
      vertex_pick ? vertex_base + {2'd0, vertex_probe[15:2]} : pair_hint_addr;
  assign probe_want = vertex_pick;
  assign probe_tag = vertex_probe[1:0];

  assign probe_entry = resp_data[probe_resp_tag*HSL_VX_W+:HSL_VX_W];
  assign probe_edge_first = probe_entry[HSL_VX_EDGE_START_LSB+:HSL_VX_EDGE_START_W];
  assign probe_degree = probe_entry[HSL_VX_DEGREE_LSB+:HSL_VX_DEGREE_W];
  assign probe_edge_span = {6'd0, probe_edge_first[2:0]} + {1'b0, probe_degree};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probed_valid_q <= 2'b00;
      edge_pending_q <= 2'b00;
    end else if (hint_flush || invalidate) begin
      probed_valid_q <= 2'b00;
      edge_pending_q <= 2'b00;
    end else begin
      if (probe_resp_valid) begin
        edge_pending_q <= {probe_edge_span > 9'd8, probe_degree != 8'd0};
      end else if (probe_ready && edge_pick) begin
        edge_pending_q <= edge_pending_q[0] ? {edge_pending_q[1], 1'b0} : 2'b00;
      end
      if (probe_ready && vertex_pick) begin
        probed_valid_q <= {probed_valid_q[0], 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (probe_resp_valid) begin
      edge_addr_q[0] <= edge_base + {3'd0, probe_edge_first[15:3]};
      edge_addr_q[1] <= edge_base + {3'd0, probe_edge_first[15:3]} + 16'd1;
    end
    if (probe_ready && vertex_pick) begin
      probed_q[0] <= vertex_probe;
      probed_q[1] <= probed_q[0];
    end
  end

  // BUFFER PORT
  // A record write and a cache fill can meet because the search runs during
  // a record. The write goes first, then the demand fill, then a prefetch
  // fill, then a chain read, and a request not yet granted keeps the port.
  reg       glb_held_q;
  reg [1:0] glb_held_pick_q;

  assign glb_pick = glb_held_q ? glb_held_pick_q : rec_glb_req ? PICK_REC :
      fill_req ? PICK_FILL : prefetch_req ? PICK_PREFETCH : PICK_CHAIN;
  assign glb_pick_rec = (glb_pick == PICK_REC);
  assign glb_req = (glb_pick == PICK_REC) ? rec_glb_req :
      (glb_pick == PICK_FILL) ? fill_req : (glb_pick == PICK_PREFETCH) ? prefetch_req :
      chain_valid;
  assign glb_we = glb_pick_rec;
  assign glb_addr = (glb_pick == PICK_REC) ? rec_glb_addr :
      (glb_pick == PICK_FILL) ? fill_addr : (glb_pick == PICK_PREFETCH) ? prefetch_addr :
      chain_addr;
  assign glb_wdata = rec_glb_wdata;
  assign rec_glb_gnt = glb_gnt && glb_pick_rec;
  assign chain_gnt = glb_gnt && (glb_pick == PICK_CHAIN);
  assign cache_glb_req = fill_req || prefetch_req;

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
  reg [HSL_GLB_RD_LAT-1:0] owner_prefetch_q;
  reg [HSL_GLB_RD_LAT-1:0] owner_chain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_fill_q     <= {HSL_GLB_RD_LAT{1'b0}};
      owner_prefetch_q <= {HSL_GLB_RD_LAT{1'b0}};
      owner_chain_q    <= {HSL_GLB_RD_LAT{1'b0}};
    end else begin
      owner_fill_q <= {owner_fill_q[HSL_GLB_RD_LAT-2:0], glb_gnt && (glb_pick == PICK_FILL)};
      owner_prefetch_q <= {
        owner_prefetch_q[HSL_GLB_RD_LAT-2:0], glb_gnt && (glb_pick == PICK_PREFETCH)
      };
      owner_chain_q <= {owner_chain_q[HSL_GLB_RD_LAT-2:0], chain_gnt};
    end
  end

  assign fill_rvalid     = glb_rvalid && owner_fill_q[HSL_GLB_RD_LAT-1];
  assign prefetch_rvalid = glb_rvalid && owner_prefetch_q[HSL_GLB_RD_LAT-1];
  assign chain_rvalid    = glb_rvalid && owner_chain_q[HSL_GLB_RD_LAT-1];

endmodule

// Chain and vertex words of the best graph chain, read ahead of the alignment item walk.
module hsl_flt_align_chains (
    clk,
    rst_n,
    start,
    stop,
    topo_base,
    chain_base,
    list_first,
    list_count,
    runs_start,
    busy,
    head_valid,
    head_last,
    head_end,
    head_count,
    head_q_start,
    head_r_start,
    head_bridge_addr,
    head_bridge_dist,
    head_seq_base,
    pop,
    list_rd_en,
    list_rd_addr,
    list_rd_data,
    chain_req,
    chain_addr,
    chain_gnt,
    chain_rvalid,
    vertex_req,
    vertex_addr,
    vertex_gnt,
    vertex_rvalid,
    glb_rdata
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer AW = HSL_ANCHOR_IDX_W;
  localparam integer CW = HSL_ANCHOR_CNT_W;
  localparam integer SW = HSL_ITEM_REF_BASE_W;
  localparam integer SLOTS = HSL_FLT_ALIGN_SLOTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer ENTRIES = 1 << SLOT_W;  // every pointer value names an entry
  localparam integer COUNT_W = $clog2(SLOTS + 1);

  input wire clk;
  input wire rst_n;

  // TILE
  input wire start;
  input wire stop;
  input wire [GA-1:0] topo_base;
  input wire [GA-1:0] chain_base;
  input wire [AW-1:0] list_first;
  input wire [CW-1:0] list_count;
  output reg runs_start;
  output wire busy;  // a read raised or in flight

  // NEXT CHAIN
  output wire head_valid;
  output wire head_last;
  output wire [AW-1:0] head_end;
  output wire [CW-1:0] head_count;
  output wire [HSL_QPOS_W-1:0] head_q_start;
  output wire [HSL_OFFSET_W-1:0] head_r_start;
  output wire [GA-1:0] head_bridge_addr;
  output wire [HSL_DIST_W-1:0] head_bridge_dist;
  output wire [SW-1:0] head_seq_base;
  input wire pop;

  // CHAIN LIST
  output wire list_rd_en;
  output wire [AW-1:0] list_rd_addr;
  input wire [AW-1:0] list_rd_data;

  // BUFFER CLIENTS
  output wire chain_req;
  output wire [GA-1:0] chain_addr;
  input wire chain_gnt;
  input wire chain_rvalid;
  output wire vertex_req;
  output wire [GA-1:0] vertex_addr;
  input wire vertex_gnt;
  input wire vertex_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  localparam [COUNT_W-1:0] COUNT_FULL = SLOTS[COUNT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam integer LAST_SLOT = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = LAST_SLOT[SLOT_W-1:0];
  localparam [CW-1:0] CW_ONE = 1;
  localparam [AW-1:0] AW_ONE = 1;

  // STATES
  localparam [1:0] CR_IDLE = 2'd0;
  localparam [1:0] CR_HEADER = 2'd1;
  localparam [1:0] CR_HEADER_WAIT = 2'd2;
  localparam [1:0] CR_RUN = 2'd3;

  reg [1:0] state_q;
  reg [GA-1:0] vertex_table_q;

  function automatic [SLOT_W-1:0] slot_next;
    input [SLOT_W-1:0] slot;
    begin
      slot_next = (slot == SLOT_LAST) ? {SLOT_W{1'b0}} : slot + SLOT_ONE;
    end
  endfunction

  // CHAIN LIST READS
  // A chain takes a slot when its index is read and keeps it until the item
  // walk takes the chain, so every word it asks for has a slot to go to.
  reg  [     AW-1:0] list_ptr_q;
  reg  [     CW-1:0] list_left_q;
  reg                list_read_q;
  reg  [COUNT_W-1:0] used_q;

  // Chain word addresses waiting for the port, oldest first.
  reg  [     GA-1:0] addr_q         [0:1];
  reg  [        1:0] addr_count_q;
  reg                chain_raised_q;
  wire               run_request;
  wire               addr_pop;
  wire               addr_push;

  assign list_rd_en = (state_q == CR_RUN) && !stop && (list_left_q != {CW{1'b0}}) &&
      (used_q != COUNT_FULL) && ({1'b0, addr_count_q} + {2'b0, list_read_q} < 3'd2);
  assign list_rd_addr = list_ptr_q;

  // A request already shown is held to its grant after a stop.
  assign run_request = (state_q == CR_RUN) && (addr_count_q != 2'd0) && (!stop || chain_raised_q);
  assign chain_req = (state_q == CR_HEADER) || run_request;
  assign chain_addr = (state_q == CR_HEADER) ? topo_base : addr_q[0];
  assign addr_pop = run_request && chain_gnt;
  assign addr_push = list_read_q && !stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_ptr_q     <= {AW{1'b0}};
      list_left_q    <= {CW{1'b0}};
      list_read_q    <= 1'b0;
      addr_count_q   <= 2'd0;
      chain_raised_q <= 1'b0;
    end else if (start) begin
      list_ptr_q     <= list_first;
      list_left_q    <= list_count;
      list_read_q    <= 1'b0;
      addr_count_q   <= 2'd0;
      chain_raised_q <= 1'b0;
    end else begin
      list_read_q    <= list_rd_en;
      chain_raised_q <= run_request && !chain_gnt;
      if (list_rd_en) begin
        list_ptr_q  <= list_ptr_q + AW_ONE;
        list_left_q <= list_left_q - CW_ONE;
      end
      addr_count_q <= addr_count_q + {1'b0, addr_push} - {1'b0, addr_pop};
    end
  end

  always @(posedge clk) begin
    if (addr_pop) begin
      addr_q[0] <= addr_q[1];
    end
    if (addr_push) begin
      if (addr_count_q == 2'd0 || (addr_count_q == 2'd1 && addr_pop)) begin
        addr_q[0] <= chain_base + {{(GA - AW) {1'b0}}, list_rd_data};
      end else begin
        addr_q[1] <= chain_base + {{(GA - AW) {1'b0}}, list_rd_data};
      end
    end
  end

  // SLOT POINTERS
  reg  [      SLOT_W-1:0] chain_ptr_q;  // next chain word to arrive
  reg  [      SLOT_W-1:0] ask_ptr_q;  // next vertex word to ask for
  reg  [      SLOT_W-1:0] vertex_ptr_q;  // next vertex word to arrive
  reg  [      SLOT_W-1:0] head_ptr_q;
  reg  [     COUNT_W-1:0] to_ask_q;  // chain words in, vertex words not asked for
  reg  [     COUNT_W-1:0] ready_q;
  reg  [     COUNT_W-1:0] chain_pending_q;  // granted, not yet returned
  reg  [     COUNT_W-1:0] vertex_pending_q;
  reg                     vertex_raised_q;
  reg  [          CW-1:0] chains_left_q;
  wire                    chain_word;
  wire                    vertex_word;
  wire                    vertex_ask;
  wire [HSL_VERTEX_W-1:0] word_vertex;
  wire [          SW-1:0] vertex_seq_base;

  assign chain_word = chain_rvalid && (state_q == CR_RUN);
  assign vertex_word = vertex_rvalid && (state_q == CR_RUN);
  assign word_vertex = glb_rdata[HSL_CHAIN_VERTEX_LSB+:HSL_VERTEX_W];

  assign vertex_ask = (state_q == CR_RUN) && (to_ask_q != {COUNT_W{1'b0}}) &&
      (!stop || vertex_raised_q);
  assign vertex_req = vertex_ask;

  // SLOTS
  reg [          AW-1:0] slot_end        [0:ENTRIES-1];
  reg [          CW-1:0] slot_count      [0:ENTRIES-1];
  reg [  HSL_QPOS_W-1:0] slot_q_start    [0:ENTRIES-1];
  reg [HSL_OFFSET_W-1:0] slot_r_start    [0:ENTRIES-1];
  reg [          GA-1:0] slot_bridge_addr[0:ENTRIES-1];
  reg [  HSL_DIST_W-1:0] slot_bridge_dist[0:ENTRIES-1];
  reg [          GA-1:0] slot_vertex_addr[0:ENTRIES-1];
  reg [             1:0] slot_vertex_low [0:ENTRIES-1];
  reg [          SW-1:0] slot_seq_base   [0:ENTRIES-1];

  assign vertex_seq_base = glb_rdata[slot_vertex_low[vertex_ptr_q]*HSL_VX_W+HSL_VX_SEQ_BASE_LSB+:SW];
  assign vertex_addr = slot_vertex_addr[ask_ptr_q];

  // Returned words of a stopped walk are dropped.
  always @(posedge clk) begin
    if (chain_word && !stop) begin
      slot_end[chain_ptr_q] <= glb_rdata[HSL_CHAIN_END_ANCHOR_LSB+:AW];
      slot_count[chain_ptr_q] <= glb_rdata[HSL_CHAIN_COUNT_LSB+:CW];
      slot_q_start[chain_ptr_q] <= glb_rdata[HSL_CHAIN_Q_START_LSB+:HSL_QPOS_W];
      slot_r_start[chain_ptr_q] <= glb_rdata[HSL_CHAIN_R_START_LSB+:HSL_OFFSET_W];
      slot_bridge_addr[chain_ptr_q] <= glb_rdata[HSL_FLT_CW_BRIDGE_ADDR_LSB+:GA];
      slot_bridge_dist[chain_ptr_q] <= glb_rdata[HSL_FLT_CW_BRIDGE_DIST_LSB+:HSL_DIST_W];
      slot_vertex_addr[chain_ptr_q] <= vertex_table_q +
          {{(GA - HSL_VERTEX_W + 2) {1'b0}}, word_vertex[HSL_VERTEX_W-1:2]};
      slot_vertex_low[chain_ptr_q] <= word_vertex[1:0];
    end
    if (vertex_word && !stop) begin
      slot_seq_base[vertex_ptr_q] <= vertex_seq_base;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= CR_IDLE;
      vertex_table_q   <= {GA{1'b0}};
      runs_start       <= 1'b0;
      used_q           <= {COUNT_W{1'b0}};
      chain_ptr_q      <= {SLOT_W{1'b0}};
      ask_ptr_q        <= {SLOT_W{1'b0}};
      vertex_ptr_q     <= {SLOT_W{1'b0}};
      head_ptr_q       <= {SLOT_W{1'b0}};
      to_ask_q         <= {COUNT_W{1'b0}};
      ready_q          <= {COUNT_W{1'b0}};
      chain_pending_q  <= {COUNT_W{1'b0}};
      vertex_pending_q <= {COUNT_W{1'b0}};
      vertex_raised_q  <= 1'b0;
      chains_left_q    <= {CW{1'b0}};
    end else if (start) begin
      state_q          <= CR_HEADER;
      runs_start       <= 1'b0;
      used_q           <= {COUNT_W{1'b0}};
      chain_ptr_q      <= {SLOT_W{1'b0}};
      ask_ptr_q        <= {SLOT_W{1'b0}};
      vertex_ptr_q     <= {SLOT_W{1'b0}};
      head_ptr_q       <= {SLOT_W{1'b0}};
      to_ask_q         <= {COUNT_W{1'b0}};
      ready_q          <= {COUNT_W{1'b0}};
      chain_pending_q  <= {COUNT_W{1'b0}};
      vertex_pending_q <= {COUNT_W{1'b0}};
      vertex_raised_q  <= 1'b0;
      chains_left_q    <= list_count;
    end else begin
      runs_start <= 1'b0;

      // bin header for the vertex table
      case (state_q)
        CR_HEADER: begin
          if (chain_gnt) begin
            state_q <= CR_HEADER_WAIT;
          end
        end
        CR_HEADER_WAIT: begin
          if (chain_rvalid) begin
            vertex_table_q <= topo_base + glb_rdata[HSL_BH_VERTEX_OFF_LSB+5+:GA];
            runs_start     <= !stop;
            state_q        <= CR_RUN;
          end
        end
        // The port's client is the back-pointer walk's before the next start.
        CR_RUN: begin
          if (((chains_left_q == {CW{1'b0}}) || stop) && !busy) begin
            state_q <= CR_IDLE;
          end
        end
        default: begin
        end
      endcase

      // chain words
      chain_pending_q <= chain_pending_q + {{(COUNT_W - 1) {1'b0}}, addr_pop} -
          {{(COUNT_W - 1) {1'b0}}, chain_word};
      if (chain_word && !stop) begin
        chain_ptr_q <= slot_next(chain_ptr_q);
      end

      // vertex words
      vertex_raised_q <= vertex_ask && !vertex_gnt;
      vertex_pending_q <= vertex_pending_q + {{(COUNT_W - 1) {1'b0}}, vertex_ask && vertex_gnt} -
          {{(COUNT_W - 1) {1'b0}}, vertex_word};
      to_ask_q <= to_ask_q + {{(COUNT_W - 1) {1'b0}}, chain_word && !stop} -
          {{(COUNT_W - 1) {1'b0}}, vertex_ask && vertex_gnt};
      if (vertex_ask && vertex_gnt) begin
        ask_ptr_q <= slot_next(ask_ptr_q);
      end
      if (vertex_word && !stop) begin
        vertex_ptr_q <= slot_next(vertex_ptr_q);
      end

      // slots
      ready_q <= ready_q + {{(COUNT_W - 1) {1'b0}}, vertex_word && !stop} -
          {{(COUNT_W - 1) {1'b0}}, pop};
      used_q <= used_q + {{(COUNT_W - 1) {1'b0}}, list_rd_en} - {{(COUNT_W - 1) {1'b0}}, pop};
      if (pop) begin
        head_ptr_q    <= slot_next(head_ptr_q);
        chains_left_q <= chains_left_q - CW_ONE;
      end
    end
  end

  // NEXT CHAIN
  assign head_valid = (state_q == CR_RUN) && (ready_q != {COUNT_W{1'b0}}) && !stop;
  assign head_last = (chains_left_q == CW_ONE);
  assign head_end = slot_end[head_ptr_q];
  assign head_count = slot_count[head_ptr_q];
  assign head_q_start = slot_q_start[head_ptr_q];
  assign head_r_start = slot_r_start[head_ptr_q];
  assign head_bridge_addr = slot_bridge_addr[head_ptr_q];
  assign head_bridge_dist = slot_bridge_dist[head_ptr_q];
  assign head_seq_base = slot_seq_base[head_ptr_q];

  assign busy = (state_q == CR_HEADER) || (state_q == CR_HEADER_WAIT) || chain_raised_q ||
      vertex_raised_q || run_request || vertex_ask || (chain_pending_q != {COUNT_W{1'b0}}) ||
      (vertex_pending_q != {COUNT_W{1'b0}});

endmodule

// Shortest-k search of one pair: heap, settlement counts, path nodes and path walk.
module hsl_gpf_search #(
    parameter integer DIST_VERTICES = 65536
) (
    input wire clk,
    input wire rst_n,

    // SEARCH REQUEST
    input  wire        start,
    input  wire        abort,
    input  wire [15:0] source,
    input  wire [15:0] source_end,
    input  wire [15:0] target,
    input  wire [15:0] target_start,
    input  wire [20:0] limit,
    input  wire [ 2:0] k,
    input  wire [15:0] vertex_base,
    input  wire [15:0] edge_base,
    output wire        done,
    output wire        truncated,
    output wire [ 4:0] found,

    // PATH HANDOFF (vertex list in the path buffer, target first)
    output wire        path_valid,
    output wire [ 8:0] path_vertices,
    input  wire        path_taken,
    output wire        path_we,
    output wire [ 7:0] path_index,
    output wire [15:0] path_vertex,

    // ARC CACHE
    output wire         cache_req_valid,
    input  wire         cache_req_ready,
    output reg  [ 15:0] cache_req_addr,
    input  wire         cache_resp_valid,
    input  wire [255:0] cache_resp_data,

    // HEAP COUNTERS
    output wire [8:0] heap_occupancy,
    output wire       heap_full
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  localparam integer KEY_W = HSL_DIST_W + HSL_VERTEX_W + HSL_PATH_NODE_W;
  localparam integer NODE_WORD_W = 39;  // two 2048x39 macros instead of many narrow ones
  localparam [12:0] NODE_LIMIT = HSL_PATH_NODES[12:0];
  localparam [8:0] PATH_LIMIT = HSL_PATH_MAX_VERTICES[8:0];

  // STATES
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_START = 5'd1;
  localparam [4:0] ST_SOURCE = 5'd2;
  localparam [4:0] ST_SOURCE_WAIT = 5'd3;
  localparam [4:0] ST_EDGE = 5'd4;
  localparam [4:0] ST_EDGE_WAIT = 5'd5;
  localparam [4:0] ST_TARGET = 5'd6;
  localparam [4:0] ST_TARGET_WAIT = 5'd7;
  localparam [4:0] ST_INSERT = 5'd8;
  localparam [4:0] ST_POP = 5'd9;
  localparam [4:0] ST_SETTLE = 5'd10;
  localparam [4:0] ST_SETTLE_WAIT = 5'd11;
  localparam [4:0] ST_NODE = 5'd12;
  localparam [4:0] ST_EXPAND = 5'd13;
  localparam [4:0] ST_EXPAND_WAIT = 5'd14;
  localparam [4:0] ST_WALK = 5'd15;
  localparam [4:0] ST_WALK_WAIT = 5'd16;
  localparam [4:0] ST_PATH = 5'd17;
  localparam [4:0] ST_DONE = 5'd18;

  reg [4:0] state_q;
  reg [15:0] source_q;
  reg [15:0] source_end_q;
  reg [15:0] target_q;
  reg [15:0] target_start_q;
  reg [20:0] limit_q;
  reg [2:0] k_q;
  reg truncated_q;
  reg [4:0] found_q;
  reg [12:0] nodes_q;
  reg [HSL_DIST_W-1:0] dist_q;
  reg [HSL_PATH_NODE_W-1:0] node_q;
  reg [7:0] degree_q;
  reg [7:0] edge_q;
  reg [16:0] edge_start_q;
  reg [15:0] next_vertex_q;
  reg [20:0] next_dist_q;
  reg [KEY_W-1:0] pop_key_q;
  reg [HSL_PATH_NODE_W-1:0] walk_node_q;
  reg [8:0] walk_count_q;

  // SUBMODULE WIRES
  wire heap_ready;
  wire heap_valid;
  wire heap_extract;
  wire [KEY_W-1:0] heap_key;
  wire [KEY_W-1:0] heap_top;
  wire heap_empty;
  wire heap_drop;
  wire heap_clear;
  wire dist_start_ready;
  wire dist_check_ready;
  wire dist_check_done;
  wire dist_check_settled;
  wire node_en;
  wire node_we;
  wire [HSL_PATH_NODE_W-1:0] node_addr;
  wire [NODE_WORD_W-1:0] node_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NODE_WORD_W-1:0] node_rdata;  // padding bits unused
  /* verilator lint_on UNUSEDSIGNAL */

  // WORD FIELDS
  // Only the length, degree, edge start and edge target fields are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_VX_W-1:0] source_entry;
  wire [HSL_VX_W-1:0] expand_entry;
  wire [HSL_VX_W-1:0] next_entry;
  wire [HSL_EDGE_W-1:0] edge_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [16:0] edge_index;
  wire [HSL_VERTEX_W-1:0] pop_vertex;
  wire [HSL_PATH_NODE_W-1:0] pop_parent;
  wire [HSL_DIST_W-1:0] pop_dist;

  assign edge_index = edge_start_q + {9'd0, edge_q};
  assign pop_vertex = pop_key_q[HSL_PATH_NODE_W+:HSL_VERTEX_W];
  assign pop_parent = pop_key_q[0+:HSL_PATH_NODE_W];
  assign pop_dist = pop_key_q[HSL_PATH_NODE_W+HSL_VERTEX_W+:HSL_DIST_W];
  assign source_entry = cache_resp_data[source_q[1:0]*HSL_VX_W+:HSL_VX_W];
  assign expand_entry = cache_resp_data[pop_vertex[1:0]*HSL_VX_W+:HSL_VX_W];
  assign next_entry = cache_resp_data[next_vertex_q[1:0]*HSL_VX_W+:HSL_VX_W];
  assign edge_entry = cache_resp_data[edge_index[2:0]*HSL_EDGE_W+:HSL_EDGE_W];

  // SEARCH ARITHMETIC
  wire [HSL_VERTEX_W-1:0] edge_target;
  wire in_range;
  wire [15:0] source_length;
  wire [15:0] source_suffix;
  wire node_full;
  wire search_over;

  assign edge_target = edge_entry[HSL_EDGE_DST_LSB+:HSL_VERTEX_W];
  assign in_range = (edge_target > source_q) && (edge_target <= target_q);
  assign source_length = source_entry[HSL_VX_LENGTH_LSB+:HSL_VX_LENGTH_W];
  assign source_suffix = (source_length > source_end_q) ? source_length - source_end_q : 16'd0;
  assign node_full = (nodes_q == NODE_LIMIT);
  assign search_over = (found_q >= {2'd0, k_q}) || heap_empty;

  always @(*) begin
    case (state_q)
      ST_SOURCE: cache_req_addr = vertex_base + {2'd0, source_q[15:2]};
      ST_EDGE:   cache_req_addr = edge_base + {2'd0, edge_index[16:3]};
      ST_TARGET: cache_req_addr = vertex_base + {2'd0, next_vertex_q[15:2]};
      default:   cache_req_addr = vertex_base + {2'd0, pop_vertex[15:2]};
    endcase
  end

  assign cache_req_valid = (state_q == ST_SOURCE) || (state_q == ST_EXPAND) ||
      ((state_q == ST_EDGE) && (edge_q != degree_q)) ||
      ((state_q == ST_TARGET) && (next_vertex_q != target_q));

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      source_q       <= 16'd0;
      source_end_q   <= 16'd0;
      target_q       <= 16'd0;
      target_start_q <= 16'd0;
      limit_q        <= 21'd0;
      k_q            <= 3'd0;
      truncated_q    <= 1'b0;
      found_q        <= 5'd0;
      nodes_q        <= 13'd0;
      dist_q         <= {HSL_DIST_W{1'b0}};
      node_q         <= {HSL_PATH_NODE_W{1'b0}};
      degree_q       <= 8'd0;
      edge_q         <= 8'd0;
      edge_start_q   <= 17'd0;
      next_vertex_q  <= 16'd0;
      next_dist_q    <= 21'd0;
      pop_key_q      <= {KEY_W{1'b0}};
      walk_node_q    <= {HSL_PATH_NODE_W{1'b0}};
      walk_count_q   <= 9'd0;
    end else if (abort) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)

        // START
        ST_IDLE: begin
          if (start) begin
            source_q       <= source;
            source_end_q   <= source_end;
            target_q       <= target;
            target_start_q <= target_start;
            limit_q        <= limit;
            k_q            <= k;
            truncated_q    <= 1'b0;
            found_q        <= 5'd0;
            nodes_q        <= 13'd1;
            state_q        <= ST_START;
          end
        end
        ST_START: begin
          if (dist_start_ready) begin
            state_q <= ST_SOURCE;
          end
        end
        ST_SOURCE: begin
          if (cache_req_ready) begin
            state_q <= ST_SOURCE_WAIT;
          end
        end
        ST_SOURCE_WAIT: begin
          if (cache_resp_valid) begin
            dist_q       <= {4'd0, source_suffix};
            node_q       <= {HSL_PATH_NODE_W{1'b0}};
            degree_q     <= source_entry[HSL_VX_DEGREE_LSB+:HSL_VX_DEGREE_W];
            edge_start_q <= {1'b0, source_entry[HSL_VX_EDGE_START_LSB+:HSL_VX_EDGE_START_W]};
            edge_q       <= 8'd0;
            state_q      <= ST_EDGE;
          end
        end

        // EXPANSION IN ADJACENCY ORDER
        ST_EDGE: begin
          if (edge_q == degree_q) begin
            state_q <= ST_POP;
          end else if (cache_req_ready) begin
            state_q <= ST_EDGE_WAIT;
          end
        end
        ST_EDGE_WAIT: begin
          if (cache_resp_valid) begin
            next_vertex_q <= edge_target;
            if (!in_range) begin
              edge_q  <= edge_q + 8'd1;
              state_q <= ST_EDGE;
            end else begin
              state_q <= ST_TARGET;
            end
          end
        end
        ST_TARGET: begin
          if (next_vertex_q == target_q) begin
            next_dist_q <= {1'b0, dist_q} + {5'd0, target_start_q};
            state_q     <= ST_INSERT;
          end else if (cache_req_ready) begin
            state_q <= ST_TARGET_WAIT;
          end
        end
        ST_TARGET_WAIT: begin
          if (cache_resp_valid) begin
            next_dist_q <= {1'b0, dist_q} + {5'd0, next_entry[HSL_VX_LENGTH_LSB+:HSL_VX_LENGTH_W]};
            state_q     <= ST_INSERT;
          end
        end
        ST_INSERT: begin
          if (next_dist_q > limit_q) begin
            edge_q  <= edge_q + 8'd1;
            state_q <= ST_EDGE;
          end else if (heap_ready) begin
            if (heap_drop) begin
              truncated_q <= 1'b1;
            end
            edge_q  <= edge_q + 8'd1;
            state_q <= ST_EDGE;
          end
        end

        // POP AND SETTLE
        ST_POP: begin
          if (search_over) begin
            state_q <= ST_DONE;
          end else if (heap_ready) begin
            pop_key_q <= heap_top;
            state_q   <= ST_SETTLE;
          end
        end
        ST_SETTLE: begin
          if (dist_check_ready) begin
            state_q <= ST_SETTLE_WAIT;
          end
        end
        ST_SETTLE_WAIT: begin
          if (dist_check_done) begin
            if (!dist_check_settled) begin
              state_q <= ST_POP;
            end else if (node_full) begin
              truncated_q <= 1'b1;
              state_q     <= ST_DONE;
            end else begin
              state_q <= ST_NODE;
            end
          end
        end
        ST_NODE: begin
          nodes_q <= nodes_q + 13'd1;
          node_q  <= nodes_q[HSL_PATH_NODE_W-1:0];
          dist_q  <= pop_dist;
          if (pop_vertex == target_q) begin
            found_q      <= found_q + 5'd1;
            walk_node_q  <= pop_parent;
            walk_count_q <= 9'd1;
            state_q      <= ST_WALK;
          end else begin
            state_q <= ST_EXPAND;
          end
        end
        ST_EXPAND: begin
          if (cache_req_ready) begin
            state_q <= ST_EXPAND_WAIT;
          end
        end
        ST_EXPAND_WAIT: begin
          if (cache_resp_valid) begin
            degree_q     <= expand_entry[HSL_VX_DEGREE_LSB+:HSL_VX_DEGREE_W];
            edge_start_q <= {1'b0, expand_entry[HSL_VX_EDGE_START_LSB+:HSL_VX_EDGE_START_W]};
            edge_q       <= 8'd0;
            state_q      <= ST_EDGE;
          end
        end

        // WALK FROM THE TARGET BACK TO NODE 0
        ST_WALK: begin
          state_q <= ST_WALK_WAIT;
        end
        ST_WALK_WAIT: begin
          walk_count_q <= walk_count_q + 9'd1;
          walk_node_q  <= node_rdata[0+:HSL_PATH_NODE_W];
          if (walk_node_q == {HSL_PATH_NODE_W{1'b0}}) begin
            state_q <= ST_PATH;
          end else if (walk_count_q == PATH_LIMIT - 9'd1) begin
            // Too long to store, the path still counts toward k.
            truncated_q <= 1'b1;
            state_q     <= ST_POP;
          end else begin
            state_q <= ST_WALK;
          end
        end
        ST_PATH: begin
          if (path_taken) begin
            state_q <= ST_POP;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // PATH BUFFER FILL
  // Node 0 is the source. It is never written, and a walk that reaches it
  // takes the source vertex from the request.
  assign path_we = ((state_q == ST_NODE) && (pop_vertex == target_q)) || (state_q == ST_WALK_WAIT);
  assign path_index = (state_q == ST_NODE) ? 8'd0 : walk_count_q[7:0];
  assign path_vertex = (state_q == ST_NODE) ? target_q :
      (walk_node_q == {HSL_PATH_NODE_W{1'b0}}) ? source_q :
      node_rdata[HSL_PATH_NODE_W+:HSL_VERTEX_W];
  assign path_valid = (state_q == ST_PATH);
  assign path_vertices = walk_count_q;

  // HEAP
  assign heap_clear = (state_q == ST_START);
  assign heap_valid = ((state_q == ST_INSERT) && (next_dist_q <= limit_q)) ||
      ((state_q == ST_POP) && !search_over);
  assign heap_extract = (state_q == ST_POP);
  assign heap_key = {next_dist_q[HSL_DIST_W-1:0], next_vertex_q, node_q};

  hsl_gpf_heap #(
      .KEY_W(KEY_W)
  ) u_heap (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (heap_clear),
      .req_valid  (heap_valid),
      .req_ready  (heap_ready),
      .req_extract(heap_extract),
      .req_key    (heap_key),
      .top_key    (heap_top),
      .occupancy  (heap_occupancy),
      .empty      (heap_empty),
      .full       (heap_full),
      .drop       (heap_drop)
  );

  // DISTANCE TABLE
  hsl_gpf_dist #(
      .VERTICES(DIST_VERTICES)
  ) u_dist (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_valid  (state_q == ST_START),
      .start_ready  (dist_start_ready),
      .check_valid  (state_q == ST_SETTLE),
      .check_ready  (dist_check_ready),
      .check_vertex (pop_vertex),
      .check_limit  (k_q),
      .check_done   (dist_check_done),
      .check_settled(dist_check_settled)
  );

  // PATH NODES
  assign node_en = (state_q == ST_NODE) || (state_q == ST_WALK);
  assign node_we = (state_q == ST_NODE);
  assign node_addr = (state_q == ST_NODE) ? nodes_q[HSL_PATH_NODE_W-1:0] : walk_node_q;
  assign node_wdata = {
    {(NODE_WORD_W - HSL_VERTEX_W - HSL_PATH_NODE_W) {1'b0}}, pop_vertex, pop_parent
  };

  hsl_ram_1p #(
      .WIDTH (NODE_WORD_W),
      .DEPTH (HSL_PATH_NODES),
      .ADDR_W(HSL_PATH_NODE_W)
  ) u_nodes (
      .clk  (clk),
      .en   (node_en),
      .we   (node_we),
      .addr (node_addr),
      .wdata(node_wdata),
      .rdata(node_rdata)
  );

  // OUTPUTS
  assign done      = (state_q == ST_DONE);
  assign truncated = truncated_q;
  assign found     = found_q;

endmodule

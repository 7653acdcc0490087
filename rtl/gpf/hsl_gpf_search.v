// Shortest-k search of one pair: pops, settlement checks, node allocation, adjacency reads and stops.
module hsl_gpf_search #(
    parameter integer DIST_VERTICES = 65536
) (
    clk,
    rst_n,
    start,
    abort,
    source,
    source_end,
    target,
    target_start,
    limit,
    k,
    vertex_base,
    edge_base,
    done,
    truncated,
    found,
    path_valid,
    path_vertices,
    path_taken,
    path_we,
    path_index,
    path_vertex,
    cache_req_valid,
    cache_req_ready,
    cache_req_addr,
    cache_resp_valid,
    cache_resp_data,
    hint_flush,
    hint_valid,
    hint_first,
    hint_second,
    heap_occupancy,
    heap_full
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  // SEARCH REQUEST
  input wire start;
  input wire abort;
  input wire [HSL_VERTEX_W-1:0] source;
  input wire [HSL_OFFSET_W-1:0] source_end;
  input wire [HSL_VERTEX_W-1:0] target;
  input wire [HSL_OFFSET_W-1:0] target_start;
  input wire [HSL_DIST_W:0] limit;
  input wire [HSL_K_W-1:0] k;
  input wire [HSL_GLB_ADDR_W-1:0] vertex_base;
  input wire [HSL_GLB_ADDR_W-1:0] edge_base;
  output wire done;
  output wire truncated;
  output wire [HSL_RANK_W-1:0] found;

  // PATH HANDOFF (vertex list in the path buffer, target first)
  output wire path_valid;
  output wire [HSL_PATH_COUNT_W-1:0] path_vertices;
  input wire path_taken;
  output wire path_we;
  output wire [HSL_PATH_POS_W-1:0] path_index;
  output wire [HSL_VERTEX_W-1:0] path_vertex;

  // ARC CACHE
  output wire cache_req_valid;
  input wire cache_req_ready;
  output wire [HSL_GLB_ADDR_W-1:0] cache_req_addr;
  input wire cache_resp_valid;
  input wire [HSL_DATA_W-1:0] cache_resp_data;

  // ADJACENCY HINTS (root and level 1 of the heap)
  output wire hint_flush;
  output wire [1:0] hint_valid;
  output wire [HSL_VERTEX_W-1:0] hint_first;
  output wire [HSL_VERTEX_W-1:0] hint_second;

  // HEAP COUNTERS
  output wire [HSL_HEAP_OCC_W-1:0] heap_occupancy;
  output wire heap_full;

  localparam integer KEY_W = HSL_DIST_W + HSL_VERTEX_W + HSL_PATH_NODE_W;
  localparam integer NODE_WORD_W = 39;  // two 2048x39 macros instead of many narrow ones
  localparam [12:0] NODE_LIMIT = HSL_PATH_NODES[12:0];

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_START = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_STOP = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // ADJACENCY FETCH STATES
  localparam [2:0] FE_IDLE = 3'd0;
  localparam [2:0] FE_VERTEX = 3'd1;
  localparam [2:0] FE_VERTEX_WAIT = 3'd2;
  localparam [2:0] FE_EDGE = 3'd3;
  localparam [2:0] FE_EDGE_WAIT = 3'd4;
  localparam [2:0] FE_END = 3'd5;
  localparam [2:0] FE_CANCEL = 3'd6;  // a discarded pop's read is still out

  reg [2:0] state_q;
  reg [HSL_VERTEX_W-1:0] source_q;
  reg [15:0] source_end_q;
  reg [HSL_VERTEX_W-1:0] target_q;
  reg [15:0] target_start_q;
  reg [20:0] limit_q;
  reg [2:0] k_q;
  reg [15:0] vertex_base_q;
  reg [15:0] edge_base_q;
  reg truncated_q;
  reg [4:0] found_q;
  reg [12:0] nodes_q;

  // POP IN FLIGHT
  reg pop_busy_q;
  reg pop_source_q;  // expansion of node 0
  reg [HSL_VERTEX_W+HSL_PATH_NODE_W-1:0] pop_key_q;  // vertex and parent
  reg [HSL_DIST_W-1:0] pop_dist_q;
  reg [20:0] slack_q;
  reg slack_none_q;
  reg check_sent_q;
  reg check_known_q;
  reg settled_q;
  reg node_done_q;
  reg discarded_q;
  reg [HSL_PATH_NODE_W-1:0] node_q;
  reg [2:0] fetch_q;
  reg [15:0] edge_first_q;
  reg [16:0] edge_end_q;
  reg [12:0] edge_word_q;

  // SUBMODULE WIRES
  wire heap_ready;
  wire heap_valid;
  wire heap_extract;
  wire [KEY_W-1:0] heap_key;
  wire [KEY_W-1:0] heap_top;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KEY_W-1:0] heap_second;  // vertex field only
  /* verilator lint_on UNUSEDSIGNAL */
  wire heap_second_valid;
  wire heap_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire heap_drop;  // never set, the search count keeps the heap below full
  /* verilator lint_on UNUSEDSIGNAL */
  wire heap_clear;
  wire heap_accept;
  wire pop_accept;
  wire dist_start_ready;
  wire dist_check_valid;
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
  wire relax_flush;
  wire relax_word_valid;
  wire batch_full;
  wire batch_drop;
  wire dropped;
  wire admitted;
  wire [8:0] count;
  wire queue_valid;
  wire [KEY_W-1:0] queue_key;
  wire root_ok;
  wire walk_start;
  wire walk_busy;
  wire walk_too_long;
  wire walk_read;
  wire [HSL_PATH_NODE_W-1:0] walk_addr;

  reg walk_start_q;
  reg [HSL_PATH_NODE_W-1:0] walk_parent_q;

  // POP FIELDS
  wire [HSL_VERTEX_W-1:0] top_vertex;

  assign top_vertex = heap_top[HSL_PATH_NODE_W+:HSL_VERTEX_W];

  wire [HSL_VERTEX_W-1:0] pop_vertex;
  wire [HSL_PATH_NODE_W-1:0] pop_parent;
  wire pop_target;

  assign pop_vertex = pop_key_q[HSL_PATH_NODE_W+:HSL_VERTEX_W];
  assign pop_parent = pop_key_q[0+:HSL_PATH_NODE_W];
  assign pop_target = (pop_vertex == target_q) && !pop_source_q;

  // VERTEX ENTRY
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_VX_W-1:0] vertex_entry;  // sequence base unused
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        15:0] vertex_length;
  wire [        15:0] source_suffix;
  wire [        15:0] edge_first;
  wire [         7:0] degree;

  assign vertex_entry = cache_resp_data[pop_vertex[1:0]*HSL_VX_W+:HSL_VX_W];
  assign vertex_length = vertex_entry[HSL_VX_LENGTH_LSB+:HSL_VX_LENGTH_W];
  assign source_suffix = (vertex_length > source_end_q) ? vertex_length - source_end_q : 16'd0;
  assign edge_first = vertex_entry[HSL_VX_EDGE_START_LSB+:HSL_VX_EDGE_START_W];
  assign degree = vertex_entry[HSL_VX_DEGREE_LSB+:HSL_VX_DEGREE_W];

  // SETTLEMENT DECISION
  // A pop is decided once its check is known: discarded at k settlements,
  // else given the next node. A full node store ends the search.
  wire decide;
  wire discard;
  wire node_full;
  wire settle;
  wire handoff;
  wire pop_end;
  wire exhausted;
  wire k_reached;

  assign node_full = (nodes_q == NODE_LIMIT);
  // The check result is used in the cycle it comes back.
  wire check_known;
  wire check_settled;

  assign check_known = check_known_q || dist_check_done;
  assign check_settled = check_known_q ? settled_q : dist_check_settled;
  assign decide = (state_q == ST_RUN) && pop_busy_q && check_known && !node_done_q && !discarded_q;
  assign discard = decide && !check_settled;
  assign settle = decide && check_settled && !node_full;
  assign handoff = (state_q == ST_RUN) && pop_busy_q && node_done_q && pop_target && !walk_busy &&
      !walk_start_q;

  assign batch_drop = discard;
  assign pop_end = handoff || (pop_busy_q && discarded_q && (fetch_q == FE_IDLE)) ||
      (pop_busy_q && node_done_q && !pop_target && (fetch_q == FE_END) && (!batch_full || admitted));
  assign exhausted = !pop_busy_q && (count == 9'd0);
  assign k_reached = (found_q >= {2'd0, k_q});

  // HEAP REQUESTS
  // An extract-min goes only with no pop in flight and a root below every
  // queued insert, so the pop is the one the one-at-a-time order takes.
  assign heap_clear = (state_q == ST_START) || (state_q == ST_STOP) || abort;
  // A request the heap has not taken is offered again unchanged.
  reg  held_q;
  reg  held_extract_q;
  wire extract_allowed;

  assign extract_allowed = (state_q == ST_RUN) && !pop_busy_q && !heap_empty && root_ok &&
      !k_reached;
  assign heap_extract = held_q ? held_extract_q : extract_allowed;
  assign heap_valid = (state_q == ST_RUN) && (held_q || extract_allowed || queue_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= 1'b0;
      held_extract_q <= 1'b0;
    end else begin
      held_q         <= heap_valid && !heap_ready && !heap_clear;
      held_extract_q <= heap_extract;
    end
  end
  assign heap_key = queue_key;
  assign heap_accept = heap_valid && heap_ready;
  assign pop_accept = heap_accept && heap_extract;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      source_q       <= {HSL_VERTEX_W{1'b0}};
      source_end_q   <= 16'd0;
      target_q       <= {HSL_VERTEX_W{1'b0}};
      target_start_q <= 16'd0;
      limit_q        <= 21'd0;
      k_q            <= 3'd0;
      vertex_base_q  <= 16'd0;
      edge_base_q    <= 16'd0;
      truncated_q    <= 1'b0;
      found_q        <= 5'd0;
      nodes_q        <= 13'd0;
      pop_busy_q     <= 1'b0;
      pop_source_q   <= 1'b0;
      pop_key_q      <= {(HSL_VERTEX_W + HSL_PATH_NODE_W) {1'b0}};
      pop_dist_q     <= {HSL_DIST_W{1'b0}};
      check_sent_q   <= 1'b0;
      check_known_q  <= 1'b0;
      settled_q      <= 1'b0;
      node_done_q    <= 1'b0;
      discarded_q    <= 1'b0;
      node_q         <= {HSL_PATH_NODE_W{1'b0}};
      walk_start_q   <= 1'b0;
    end else if (abort) begin
      state_q    <= ST_IDLE;
      pop_busy_q <= 1'b0;
    end else begin
      walk_start_q <= handoff;

      case (state_q)

        // START AND NODE 0
        ST_IDLE: begin
          if (start) begin
            source_q       <= source;
            source_end_q   <= source_end;
            target_q       <= target;
            target_start_q <= target_start;
            limit_q        <= limit;
            k_q            <= k;
            vertex_base_q  <= vertex_base;
            edge_base_q    <= edge_base;
            truncated_q    <= 1'b0;
            found_q        <= 5'd0;
            nodes_q        <= 13'd1;
            state_q        <= ST_START;
          end
        end
        ST_START: begin
          if (dist_start_ready && (fetch_q == FE_IDLE)) begin
            pop_busy_q    <= 1'b1;
            pop_source_q  <= 1'b1;
            pop_key_q     <= {source_q, {HSL_PATH_NODE_W{1'b0}}};
            check_known_q <= 1'b1;
            settled_q     <= 1'b1;
            node_done_q   <= 1'b1;
            discarded_q   <= 1'b0;
            node_q        <= {HSL_PATH_NODE_W{1'b0}};
            state_q       <= ST_RUN;
          end
        end

        // POPS
        ST_RUN: begin
          if (pop_accept) begin
            pop_busy_q    <= 1'b1;
            pop_source_q  <= 1'b0;
            pop_key_q     <= heap_top[0+:HSL_VERTEX_W+HSL_PATH_NODE_W];
            pop_dist_q    <= heap_top[HSL_PATH_NODE_W+HSL_VERTEX_W+:HSL_DIST_W];
            check_sent_q  <= 1'b0;
            check_known_q <= 1'b0;
            node_done_q   <= 1'b0;
            discarded_q   <= 1'b0;
          end else if (pop_end) begin
            pop_busy_q <= 1'b0;
          end

          if (pop_source_q && (fetch_q == FE_VERTEX_WAIT) && cache_resp_valid) begin
            pop_dist_q <= {4'd0, source_suffix};
          end

          if (dist_check_valid && dist_check_ready) begin
            check_sent_q <= 1'b1;
          end
          if (dist_check_done) begin
            check_known_q <= 1'b1;
            settled_q     <= dist_check_settled;
          end

          if (discard) begin
            discarded_q <= 1'b1;
          end

          if (settle) begin
            nodes_q     <= nodes_q + 13'd1;
            node_q      <= nodes_q[HSL_PATH_NODE_W-1:0];
            node_done_q <= 1'b1;
          end

          if (handoff) begin
            found_q <= found_q + 5'd1;
          end

          if (decide && check_settled && node_full) begin
            truncated_q <= 1'b1;
            state_q     <= ST_STOP;
          end else if (!pop_accept && !handoff && !walk_start_q && (exhausted || k_reached)) begin
            state_q <= ST_STOP;
          end

          if (dropped || walk_too_long) begin
            truncated_q <= 1'b1;
          end
        end

        // STOP
        // The heap is cleared on entry, and the search is done once the
        // walk and the record of its last path are through.
        ST_STOP: begin
          pop_busy_q <= 1'b0;
          if (walk_too_long) begin
            truncated_q <= 1'b1;
          end
          if (!walk_busy && (fetch_q == FE_IDLE)) begin
            state_q <= ST_DONE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // THRESHOLD SLACK
  // The slack of the pop in flight is ready a cycle after its distance, long
  // before its first adjacency word returns.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slack_q      <= 21'd0;
      slack_none_q <= 1'b0;
    end else begin
      {slack_none_q, slack_q} <= {1'b0, limit_q} - {2'd0, pop_dist_q};
    end
  end

  // ADJACENCY FETCH
  // The vertex entry is read at the pop, before the check is known, and
  // the adjacency words follow, one batch at a time.
  wire [12:0] next_word;
  wire        last_word;

  assign next_word = edge_word_q + 13'd1;
  assign last_word = ({1'b0, next_word, 3'd0} >= edge_end_q);

  // A discarded pop, a stop or an abort cancels the fetch, but a request
  // already offered to the cache stays until taken and its data is waited
  // for, so a handshake is never withdrawn and no other requester sees it.
  reg  cancel_q;
  wire cancel;

  assign cancel = cancel_q || discard || (state_q == ST_STOP) || abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q      <= FE_IDLE;
      cancel_q     <= 1'b0;
      edge_first_q <= 16'd0;
      edge_end_q   <= 17'd0;
      edge_word_q  <= 13'd0;
    end else if (cancel) begin
      cancel_q <= 1'b1;
      case (fetch_q)
        FE_VERTEX, FE_EDGE: begin
          if (!cache_req_valid) begin
            fetch_q  <= FE_IDLE;
            cancel_q <= 1'b0;
          end else if (cache_req_ready) begin
            fetch_q <= FE_CANCEL;
          end
        end
        FE_VERTEX_WAIT, FE_EDGE_WAIT, FE_CANCEL: begin
          if (cache_resp_valid) begin
            fetch_q  <= FE_IDLE;
            cancel_q <= 1'b0;
          end else begin
            fetch_q <= FE_CANCEL;
          end
        end
        default: begin
          fetch_q  <= FE_IDLE;
          cancel_q <= 1'b0;
        end
      endcase
    end else begin
      case (fetch_q)
        FE_IDLE: begin
          if (pop_accept) begin
            fetch_q <= (top_vertex == target_q) ? FE_END : cache_req_ready ? FE_VERTEX_WAIT : FE_VERTEX;
          end else if ((state_q == ST_START) && dist_start_ready) begin
            fetch_q <= FE_VERTEX;
          end
        end
        FE_VERTEX: begin
          if (cache_req_ready) begin
            fetch_q <= FE_VERTEX_WAIT;
          end
        end
        FE_VERTEX_WAIT: begin
          if (cache_resp_valid) begin
            edge_first_q <= edge_first;
            edge_end_q   <= {1'b0, edge_first} + {9'd0, degree};
            edge_word_q  <= edge_first[15:3];
            fetch_q      <= (degree == 8'd0) ? FE_END : FE_EDGE;
          end
        end
        FE_EDGE: begin
          if (!batch_full && cache_req_ready) begin
            fetch_q <= FE_EDGE_WAIT;
          end
        end
        FE_EDGE_WAIT: begin
          if (cache_resp_valid) begin
            edge_word_q <= next_word;
            fetch_q     <= last_word ? FE_END : FE_EDGE;
          end
        end
        FE_END: begin
          if (pop_end) begin
            fetch_q <= FE_IDLE;
          end
        end
        default: begin
          if (cache_resp_valid) begin
            fetch_q <= FE_IDLE;
          end
        end
      endcase
    end
  end

  wire early_fetch;

  assign early_fetch = (fetch_q == FE_IDLE) && pop_accept && (top_vertex != target_q);
  assign cache_req_valid = early_fetch || (fetch_q == FE_VERTEX) ||
      ((fetch_q == FE_EDGE) && !batch_full);
  assign cache_req_addr = early_fetch ? vertex_base_q + {2'd0, top_vertex[15:2]} :
      (fetch_q == FE_VERTEX) ? vertex_base_q + {2'd0, pop_vertex[15:2]} :
      edge_base_q + {3'd0, edge_word_q};
  assign relax_word_valid = (fetch_q == FE_EDGE_WAIT) && cache_resp_valid;

  // HEAP
  hsl_gpf_heap #(
      .KEY_W(KEY_W)
  ) u_heap (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (heap_clear),
      .req_valid   (heap_valid),
      .req_ready   (heap_ready),
      .req_extract (heap_extract),
      .req_key     (heap_key),
      .top_key     (heap_top),
      .second_key  (heap_second),
      .second_valid(heap_second_valid),
      .occupancy   (heap_occupancy),
      .empty       (heap_empty),
      .full        (heap_full),
      .drop        (heap_drop)
  );

  // RELAXATION AND INSERT QUEUE
  assign relax_flush = heap_clear;

  hsl_gpf_relax #(
      .KEY_W(KEY_W)
  ) u_relax (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (relax_flush),
      .batch_drop        (batch_drop),
      .word_valid        (relax_word_valid),
      .word_data         (cache_resp_data),
      .word_number       (edge_word_q),
      .list_first        (edge_first_q),
      .list_end          (edge_end_q),
      .source            (source_q),
      .target            (target_q),
      .target_start      (target_start_q),
      .distance          (pop_dist_q),
      .slack             (slack_q),
      .slack_none        (slack_none_q),
      .node              (node_q),
      .admit_enable      (pop_busy_q && node_done_q && (state_q == ST_RUN)),
      .batch_full        (batch_full),
      .admitted          (admitted),
      .dropped           (dropped),
      .pop_taken         (pop_accept),
      .count             (count),
      .heap_top          (heap_top),
      .heap_empty        (heap_empty),
      .heap_accept       (heap_accept),
      .heap_insert_accept(heap_accept && !heap_extract),
      .queue_valid       (queue_valid),
      .queue_key         (queue_key),
      .root_ok           (root_ok)
  );

  // DISTANCE TABLE
  // The check and the vertex read of a pop start in the cycle of its extract.
  assign dist_check_valid = (state_q == ST_RUN) &&
      (pop_accept || (pop_busy_q && !pop_source_q && !check_sent_q));

  hsl_gpf_dist #(
      .VERTICES(DIST_VERTICES)
  ) u_dist (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_valid  (state_q == ST_START),
      .start_ready  (dist_start_ready),
      .check_valid  (dist_check_valid),
      .check_ready  (dist_check_ready),
      .check_vertex (pop_accept ? top_vertex : pop_vertex),
      .check_limit  (k_q),
      .check_done   (dist_check_done),
      .check_settled(dist_check_settled)
  );

  // PATH NODES
  // A settlement writes its node, and the walk reads in the other cycles.
  assign node_we = settle;
  assign node_en = node_we || walk_read;
  assign node_addr = node_we ? nodes_q[HSL_PATH_NODE_W-1:0] : walk_addr;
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

  // WALK
  assign walk_start = walk_start_q;

  hsl_gpf_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .start         (walk_start),
      .target_vertex (target_q),
      .source_vertex (source_q),
      .parent        (walk_parent_q),
      .busy          (walk_busy),
      .too_long      (walk_too_long),
      .path_valid    (path_valid),
      .path_vertices (path_vertices),
      .path_taken    (path_taken),
      .path_we       (path_we),
      .path_index    (path_index),
      .path_vertex   (path_vertex),
      .node_read     (walk_read),
      .node_addr     (walk_addr),
      .node_port_free(!node_we),
      .node_word     (node_rdata[0+:HSL_VERTEX_W+HSL_PATH_NODE_W])
  );

  always @(posedge clk) begin
    if (handoff) begin
      walk_parent_q <= pop_parent;
    end
  end

  // ADJACENCY HINTS
  // The two smallest keys of the heap are the next pops unless a smaller
  // key is inserted first, so their lists are prefetched.
  // The level 1 key is registered for the prefetch, because the heap's own
  // paths from it are its critical ones.
  reg hint_second_valid_q;
  reg [HSL_VERTEX_W-1:0] hint_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_second_valid_q <= 1'b0;
    end else begin
      hint_second_valid_q <= (state_q == ST_RUN) && heap_second_valid && !heap_clear;
    end
  end

  always @(posedge clk) begin
    hint_second_q <= heap_second[HSL_PATH_NODE_W+:HSL_VERTEX_W];
  end

  assign hint_flush = heap_clear;
  assign hint_valid = {
    hint_second_valid_q && !heap_clear, (state_q == ST_RUN) && !heap_empty && !heap_clear
  };
  assign hint_first = top_vertex;
  assign hint_second = hint_second_q;

  // OUTPUTS
  assign done = (state_q == ST_DONE);
  assign truncated = truncated_q;
  assign found = found_q;

endmodule

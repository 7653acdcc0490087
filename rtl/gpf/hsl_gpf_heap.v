// Pipelined 256-entry min-heap with one compare-and-swap per level and operation.
module hsl_gpf_heap #(
    parameter integer KEY_W = 48
) (
    clk,
    rst_n,
    clear,
    req_valid,
    req_ready,
    req_extract,
    req_key,
    top_key,
    second_key,
    second_valid,
    occupancy,
    empty,
    full,
    drop
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire req_valid;
  output wire req_ready;
  input wire req_extract;
  input wire [KEY_W-1:0] req_key;
  output wire [KEY_W-1:0] top_key;
  output wire [KEY_W-1:0] second_key;  // level 1, the smallest key below the root
  output wire second_valid;
  output wire [HSL_HEAP_OCC_W-1:0] occupancy;
  output wire empty;
  output wire full;
  output wire drop;

  // GEOMETRY
  // Level 0 is a root with one child, levels 1 to 8 a complete tree of 255
  // nodes, so 256 keys fit and every level below the root halves its subtree.
  localparam integer LEVELS = 9;
  localparam integer LAST_LEVEL = LEVELS - 1;
  localparam integer NODE_W = 8;
  localparam integer COUNT_W = 9;
  localparam integer TREE_NODES = 255;
  localparam [COUNT_W-1:0] ROOT_CAPACITY = 9'd256;
  localparam [1:0] INSERT_GAP = 2'd2;
  localparam [1:0] EXTRACT_GAP = 2'd3;

  // STAGE INPUTS (index = level the operation works on)
  wire               next_valid      [      0:LEVELS];
  wire               next_extract    [      0:LEVELS];
  wire [ NODE_W-1:0] next_node       [      0:LEVELS];
  wire [  KEY_W-1:0] next_key        [      0:LEVELS];

  // SUBTREE COUNTS OF THE TREE (breadth-first, level 1 first)
  wire [COUNT_W-1:0] tree_count      [0:TREE_NODES-1];

  // LEVEL MEMORY PORTS (level 2 and deeper)
  wire               read_insert_en  [      0:LEVELS];
  wire               read_insert_odd [      0:LEVELS];
  wire [ NODE_W-1:0] read_insert_addr[      0:LEVELS];
  wire               read_delete_en  [      0:LEVELS];
  wire [ NODE_W-1:0] read_delete_addr[      0:LEVELS];
  wire [  KEY_W-1:0] level_even_rdata[      0:LEVELS];
  wire [  KEY_W-1:0] level_odd_rdata [      0:LEVELS];
  wire [  KEY_W-1:0] level1_key;

  // ISSUE SPACING
  reg  [        1:0] gap_q;
  wire               accept;
  wire               accept_insert;
  wire               accept_extract;

  assign req_ready      = !clear && (gap_q >= (req_extract ? EXTRACT_GAP : INSERT_GAP));
  assign accept         = req_valid && req_ready;
  assign accept_insert  = accept && !req_extract;
  assign accept_extract = accept && req_extract;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= EXTRACT_GAP;
    end else if (clear) begin
      gap_q <= EXTRACT_GAP;
    end else if (accept) begin
      gap_q <= 2'd1;
    end else if (gap_q != EXTRACT_GAP) begin
      gap_q <= gap_q + 2'd1;
    end
  end

  // ROOT (LEVEL 0)
  reg  [  KEY_W-1:0] root_key_q;
  reg  [COUNT_W-1:0] root_count_q;
  wire               root_full;
  wire               root_empty;
  wire               insert_keeps_root;

  assign root_full = (root_count_q == ROOT_CAPACITY);
  assign root_empty = (root_count_q == {COUNT_W{1'b0}});
  assign insert_keeps_root = (root_key_q < req_key);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_count_q <= {COUNT_W{1'b0}};
    end else if (clear) begin
      root_count_q <= {COUNT_W{1'b0}};
    end else if (accept_insert && !root_full) begin
      root_count_q <= root_count_q + 9'd1;
    end else if (accept_extract) begin
      root_count_q <= root_count_q - 9'd1;
    end
  end

  always @(posedge clk) begin
    if (accept_insert && !root_full && (root_empty || !insert_keeps_root)) begin
      root_key_q <= req_key;
    end else if (accept_extract && (tree_count[0] != {COUNT_W{1'b0}})) begin
      root_key_q <= level1_key;
    end
  end

  // An insert carries the larger key into level 1. An extract moves the hole
  // to level 1 and reads its two children at once.
  assign next_valid[1]       = (accept_insert && !root_full && !root_empty) ||
      (accept_extract && (tree_count[0] != {COUNT_W{1'b0}}));
  assign next_extract[1] = req_extract;
  assign next_node[1] = {NODE_W{1'b0}};
  assign next_key[1] = insert_keeps_root ? req_key : root_key_q;
  assign read_delete_en[2] = accept_extract && (tree_count[0] != {COUNT_W{1'b0}});
  assign read_delete_addr[2] = {NODE_W{1'b0}};

  assign next_valid[0] = 1'b0;
  assign next_extract[0] = 1'b0;
  assign next_node[0] = {NODE_W{1'b0}};
  assign next_key[0] = {KEY_W{1'b0}};

  // Reads that no stage issues.
  assign read_insert_en[0] = 1'b0;
  assign read_insert_odd[0] = 1'b0;
  assign read_insert_addr[0] = {NODE_W{1'b0}};
  assign read_insert_en[1] = 1'b0;
  assign read_insert_odd[1] = 1'b0;
  assign read_insert_addr[1] = {NODE_W{1'b0}};
  assign read_insert_en[9] = 1'b0;
  assign read_insert_odd[9] = 1'b0;
  assign read_insert_addr[9] = {NODE_W{1'b0}};
  assign read_delete_en[0] = 1'b0;
  assign read_delete_addr[0] = {NODE_W{1'b0}};
  assign read_delete_en[1] = 1'b0;
  assign read_delete_addr[1] = {NODE_W{1'b0}};
  assign read_delete_en[9] = 1'b0;
  assign read_delete_addr[9] = {NODE_W{1'b0}};
  assign level_even_rdata[0] = {KEY_W{1'b0}};
  assign level_odd_rdata[0] = {KEY_W{1'b0}};
  assign level_even_rdata[1] = {KEY_W{1'b0}};
  assign level_odd_rdata[1] = {KEY_W{1'b0}};
  assign level_even_rdata[9] = {KEY_W{1'b0}};
  assign level_odd_rdata[9] = {KEY_W{1'b0}};

  // TREE LEVELS
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LAST_LEVEL; level = level + 1) begin : g_level

      localparam integer NODES = 1 << (level - 1);
      localparam integer FIRST = NODES - 1;
      localparam integer CNT_W = LEVELS - level;
      localparam [CNT_W-1:0] CAPACITY = {CNT_W{1'b1}};
      localparam [COUNT_W-1:0] CHILD_CAPACITY = (1 << (LEVELS - level - 1)) - 1;
      // Level 2 keeps a second, unused word so that no read passes the array end.
      localparam integer MEM_DEPTH = (NODES > 2) ? NODES / 2 : 2;
      localparam integer MEM_ADDR_W = (MEM_DEPTH > 1) ? $clog2(MEM_DEPTH) : 1;
      localparam integer IDX_W = (NODES > 1) ? $clog2(NODES) : 1;

      // Stage registers
      reg              stage_valid_q;
      reg              stage_extract_q;
      reg [NODE_W-1:0] stage_node_q;
      reg [ KEY_W-1:0] stage_key_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_valid_q <= 1'b0;
        end else begin
          stage_valid_q <= next_valid[level] && !clear;
        end
      end

      always @(posedge clk) begin
        stage_extract_q <= next_extract[level];
        stage_node_q    <= next_node[level];
        stage_key_q     <= next_key[level];
      end

      // Own node
      wire [IDX_W-1:0] own_index;
      wire [CNT_W-1:0] own_count;
      wire [KEY_W-1:0] own_key;
      wire             own_empty;

      assign own_index = stage_node_q[IDX_W-1:0];
      assign own_count = tree_count[FIRST+{{(32-IDX_W) {1'b0}}, own_index}][CNT_W-1:0];
      assign own_empty = (own_count == {CNT_W{1'b0}});

      // Children
      wire [COUNT_W-1:0] left_count;
      wire [COUNT_W-1:0] right_count;
      wire               left_valid;
      wire               right_valid;
      wire               pick_right;
      wire [  KEY_W-1:0] child_key;
      wire               go_right;

      if (level < LAST_LEVEL) begin : g_children
        assign left_count  = tree_count[2*NODES-1+2*own_index];
        assign right_count = tree_count[2*NODES+2*own_index];
      end else begin : g_leaf
        assign left_count  = {COUNT_W{1'b0}};
        assign right_count = {COUNT_W{1'b0}};
      end

      assign left_valid = (left_count != {COUNT_W{1'b0}});
      assign right_valid = (right_count != {COUNT_W{1'b0}});
      assign pick_right = right_valid &&
          (!left_valid || (level_odd_rdata[level+1] < level_even_rdata[level+1]));
      assign child_key = pick_right ? level_odd_rdata[level+1] : level_even_rdata[level+1];
      assign go_right = (left_count >= CHILD_CAPACITY);

      // Stage decisions
      wire              do_insert;
      wire              do_extract;
      wire              insert_here;
      wire              insert_down;
      wire              extract_down;
      wire              keep_own;
      wire              write_en;
      wire [ KEY_W-1:0] write_key;
      wire [NODE_W-1:0] child_node;

      // A clear is left out of the stage decisions, so the late search abort
      // does not reach the level memories' enables. The counts and the stage
      // valids still take the clear, so the keys written or read in that
      // cycle are never used.
      assign do_insert = stage_valid_q && !stage_extract_q;
      assign do_extract = stage_valid_q && stage_extract_q;
      assign insert_here = do_insert && own_empty;
      assign insert_down = do_insert && !own_empty;
      assign extract_down = do_extract && (left_valid || right_valid);
      assign keep_own = (own_key < stage_key_q);
      assign write_en = insert_here || (insert_down && !keep_own) || extract_down;
      assign write_key = do_extract ? child_key : stage_key_q;
      assign child_node = {stage_node_q[NODE_W-2:0], (do_extract ? pick_right : go_right)};

      assign next_valid[level+1] = insert_down || extract_down;
      assign next_extract[level+1] = stage_extract_q;
      assign next_node[level+1] = child_node;
      assign next_key[level+1] = keep_own ? stage_key_q : own_key;

      // An insert reads the key of the node it moves to, an extract the two
      // children of that node, so the data is there when the stage runs.
      if (level < LAST_LEVEL) begin : g_read_next
        assign read_insert_en[level+1]   = insert_down;
        assign read_insert_odd[level+1]  = go_right;
        assign read_insert_addr[level+1] = stage_node_q;
      end

      if (level + 2 <= LAST_LEVEL) begin : g_read_below
        assign read_delete_en[level+2]   = extract_down;
        assign read_delete_addr[level+2] = child_node;
      end

      // Subtree counts
      for (node = 0; node < NODES; node = node + 1) begin : g_count
        reg  [CNT_W-1:0] count_q;
        wire             here;

        assign here = (own_index == node);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= {CNT_W{1'b0}};
          end else if (clear) begin
            count_q <= {CNT_W{1'b0}};
          end else if (here && do_insert && (own_count != CAPACITY)) begin
            count_q <= count_q + {{(CNT_W - 1) {1'b0}}, 1'b1};
          end else if (here && do_extract && !own_empty) begin
            count_q <= count_q - {{(CNT_W - 1) {1'b0}}, 1'b1};
          end
        end

        if (CNT_W < COUNT_W) begin : g_wide
          assign tree_count[FIRST+node] = {{(COUNT_W - CNT_W) {1'b0}}, count_q};
        end else begin : g_same
          assign tree_count[FIRST+node] = count_q;
        end
      end

      // Keys
      if (level == 1) begin : g_register
        reg [KEY_W-1:0] key_q;

        always @(posedge clk) begin
          if (write_en) begin
            key_q <= write_key;
          end
        end

        assign own_key    = key_q;
        assign level1_key = key_q;

      end else begin : g_memory
        wire                  read_even;
        wire                  read_odd;
        wire [MEM_ADDR_W-1:0] read_addr;
        wire [MEM_ADDR_W-1:0] write_addr;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [    NODE_W-1:0] write_index;  // upper bits beyond the level unused
        /* verilator lint_on UNUSEDSIGNAL */

        assign read_even = read_delete_en[level] || (read_insert_en[level] && !read_insert_odd[level]);
        assign read_odd = read_delete_en[level] || (read_insert_en[level] && read_insert_odd[level]);

        if (level == 2) begin : g_single
          assign read_addr  = 1'b0;
          assign write_addr = 1'b0;
        end else begin : g_multi
          assign read_addr = read_delete_en[level] ? read_delete_addr[level][MEM_ADDR_W-1:0] :
              read_insert_addr[level][MEM_ADDR_W-1:0];
          assign write_addr = write_index[MEM_ADDR_W:1];
        end

        assign write_index = stage_node_q;

        hsl_ram_1r1w #(
            .WIDTH (KEY_W),
            .DEPTH (MEM_DEPTH),
            .ADDR_W(MEM_ADDR_W)
        ) u_even (
            .clk    (clk),
            .rd_en  (read_even),
            .rd_addr(read_addr),
            .rd_data(level_even_rdata[level]),
            .wr_en  (write_en && !write_index[0]),
            .wr_addr(write_addr),
            .wr_data(write_key)
        );

        hsl_ram_1r1w #(
            .WIDTH (KEY_W),
            .DEPTH (MEM_DEPTH),
            .ADDR_W(MEM_ADDR_W)
        ) u_odd (
            .clk    (clk),
            .rd_en  (read_odd),
            .rd_addr(read_addr),
            .rd_data(level_odd_rdata[level]),
            .wr_en  (write_en && write_index[0]),
            .wr_addr(write_addr),
            .wr_data(write_key)
        );

        assign own_key = stage_node_q[0] ? level_odd_rdata[level] : level_even_rdata[level];
      end

    end
  endgenerate

  // OUTPUTS
  assign top_key      = root_key_q;
  assign second_key   = level1_key;
  assign second_valid = (tree_count[0] != {COUNT_W{1'b0}});
  assign occupancy    = root_count_q;
  assign empty        = root_empty;
  assign full         = root_full;
  assign drop         = accept_insert && root_full;

endmodule

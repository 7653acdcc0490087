// Relaxation of one adjacency word, admission against the search count, and the insert queue.
module hsl_gpf_relax #(
    parameter integer KEY_W = 48
) (
    clk,
    rst_n,
    flush,
    batch_drop,
    word_valid,
    word_data,
    word_number,
    list_first,
    list_end,
    source,
    target,
    target_start,
    distance,
    slack,
    slack_none,
    node,
    admit_enable,
    batch_full,
    admitted,
    dropped,
    pop_taken,
    count,
    heap_top,
    heap_empty,
    heap_accept,
    heap_insert_accept,
    queue_valid,
    queue_key,
    root_ok
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire batch_drop;  // the pop in flight was discarded

  // ADJACENCY WORD OF THE POP IN FLIGHT
  input wire word_valid;
  input wire [HSL_DATA_W-1:0] word_data;
  input wire [HSL_EDGE_WORD_W-1:0] word_number;
  input wire [HSL_VX_EDGE_START_W-1:0] list_first;
  input wire [HSL_VX_EDGE_START_W:0] list_end;
  input wire [HSL_VERTEX_W-1:0] source;
  input wire [HSL_VERTEX_W-1:0] target;
  input wire [HSL_OFFSET_W-1:0] target_start;
  input wire [HSL_DIST_W-1:0] distance;
  input wire [HSL_DIST_W:0] slack;  // threshold minus distance
  input wire slack_none;  // distance already past the threshold
  input wire [HSL_PATH_NODE_W-1:0] node;

  // ADMISSION
  input wire admit_enable;
  output wire batch_full;
  output wire admitted;
  output wire dropped;
  input wire pop_taken;
  output wire [HSL_HEAP_OCC_W-1:0] count;

  // HEAP
  input wire [KEY_W-1:0] heap_top;
  input wire heap_empty;
  input wire heap_accept;
  input wire heap_insert_accept;
  output wire queue_valid;
  output wire [KEY_W-1:0] queue_key;
  output wire root_ok;

  localparam integer LANES = HSL_EDGES_PER_WORD;
  localparam [8:0] CAPACITY = HSL_HEAP_DEPTH[8:0];

  // RELAX
  reg  [       LANES-1:0] batch_valid_q;
  reg  [            15:0] batch_weight_q[0:LANES-1];
  reg  [HSL_VERTEX_W-1:0] batch_vertex_q[0:LANES-1];
  reg                     batch_full_q;
  wire [       LANES-1:0] lane_keep;
  wire [            15:0] lane_weight   [0:LANES-1];
  wire [HSL_VERTEX_W-1:0] lane_vertex   [0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [2:0] LANE_ID = lane;
      wire [HSL_EDGE_W-1:0] entry;
      wire [          16:0] index;
      wire [          15:0] weight;
      wire                  in_list;
      wire                  in_range;

      assign entry = word_data[lane*HSL_EDGE_W+:HSL_EDGE_W];
      assign index = {1'b0, word_number, LANE_ID};
      assign in_list = (index >= {1'b0, list_first}) && (index < list_end);
      assign lane_vertex[lane] = entry[HSL_EDGE_DST_LSB+:HSL_VERTEX_W];
      assign in_range = (lane_vertex[lane] > source) && (lane_vertex[lane] <= target);
      assign weight = (lane_vertex[lane] == target) ? target_start :
          entry[HSL_EDGE_LENGTH_LSB+:HSL_EDGE_LENGTH_W];
      assign lane_weight[lane] = weight;
      assign lane_keep[lane] = in_list && in_range && !slack_none && ({5'd0, weight} <= slack);
    end
  endgenerate

  wire admit;

  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_full_q  <= 1'b0;
      batch_valid_q <= {LANES{1'b0}};
    end else if (flush || batch_drop) begin
      batch_full_q  <= 1'b0;
      batch_valid_q <= {LANES{1'b0}};
    end else if (word_valid) begin
      batch_full_q  <= 1'b1;
      batch_valid_q <= lane_keep;
    end else if (admit) begin
      batch_full_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (word_valid) begin
      for (n = 0; n < LANES; n = n + 1) begin
        batch_weight_q[n] <= lane_weight[n];
        batch_vertex_q[n] <= lane_vertex[n];
      end
    end
  end

  // ADMISSION
  // The first entries of the batch that fit the search count are kept, the
  // rest are dropped, exactly as one-by-one inserts into a full heap would be.
  reg  [      8:0] count_q;
  reg  [LANES-1:0] queue_valid_q;
  reg  [KEY_W-1:0] queue_key_q   [0:LANES-1];
  wire [      8:0] room;
  wire             room_wide;
  wire [LANES-1:0] kept;
  wire [      3:0] kept_count;
  wire [      2:0] earlier       [0:LANES-1];

  assign room = CAPACITY - count_q;
  assign room_wide = (room >= LANES[8:0]);

  assign earlier[0] = 3'd0;
  generate
    for (lane = 1; lane < LANES; lane = lane + 1) begin : g_before
      assign earlier[lane] = earlier[lane-1] + {2'd0, batch_valid_q[lane-1]};
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_kept
      assign kept[lane] = batch_valid_q[lane] && (room_wide || ({6'd0, earlier[lane]} < room));
    end
  endgenerate

  assign kept_count = {3'd0, kept[0]} + {3'd0, kept[1]} + {3'd0, kept[2]} + {3'd0, kept[3]} +
      {3'd0, kept[4]} + {3'd0, kept[5]} + {3'd0, kept[6]} + {3'd0, kept[7]};
  assign admit = batch_full_q && admit_enable && (queue_valid_q == {LANES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 9'd0;
    end else if (flush) begin
      count_q <= 9'd0;
    end else if (admit) begin
      count_q <= count_q + {5'd0, kept_count};
    end else if (pop_taken) begin
      count_q <= count_q - 9'd1;
    end
  end

  // INSERT QUEUE (one batch, issued in adjacency order)
  // The distances are added as the batch enters the queue, which keeps the
  // adders off the path from the cache read data.
  reg  [LANES-1:0] head;
  wire [LANES-1:0] taken;

  always @(*) begin
    head = {LANES{1'b0}};
    for (n = LANES - 1; n >= 0; n = n - 1) begin
      if (queue_valid_q[n]) begin
        head = {LANES{1'b0}};
        head[n] = 1'b1;
      end
    end
  end

  assign taken = heap_insert_accept ? head : {LANES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= {LANES{1'b0}};
    end else if (flush) begin
      queue_valid_q <= {LANES{1'b0}};
    end else if (admit) begin
      queue_valid_q <= kept;
    end else begin
      queue_valid_q <= queue_valid_q & ~taken;
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      for (n = 0; n < LANES; n = n + 1) begin
        queue_key_q[n] <= {
          distance + {{(HSL_DIST_W - 16) {1'b0}}, batch_weight_q[n]}, batch_vertex_q[n], node
        };
      end
    end
  end

  reg [KEY_W-1:0] head_key;

  always @(*) begin
    head_key = {KEY_W{1'b0}};
    for (n = 0; n < LANES; n = n + 1) begin
      if (head[n]) begin
        head_key = queue_key_q[n];
      end
    end
  end

  // ROOT AGAINST THE QUEUE
  // The compare is registered, so it is used only when neither the heap nor
  // the queue changed in the cycle it was made in. An empty heap never passes.
  reg              root_ok_q;
  reg              root_fresh_q;
  wire [LANES-1:0] root_below;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_below
      assign root_below[lane] = !queue_valid_q[lane] || (heap_top < queue_key_q[lane]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_ok_q    <= 1'b0;
      root_fresh_q <= 1'b0;
    end else begin
      root_ok_q    <= !heap_empty && (&root_below);
      root_fresh_q <= !(flush || admit || heap_accept);
    end
  end

  // OUTPUTS
  assign batch_full = batch_full_q;
  assign admitted = admit;
  assign dropped = admit && (kept != batch_valid_q);
  assign count = count_q;
  assign queue_valid = (queue_valid_q != {LANES{1'b0}});
  assign queue_key = head_key;
  assign root_ok = root_ok_q && root_fresh_q;

endmodule

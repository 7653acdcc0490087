// Edit-distance results folded into a pair table, with one pair word write per pair.
module hsl_flt_edit_fold #(
    parameter integer ENTRIES = 16
) (
    clk,
    rst_n,
    start,
    region_top,
    alloc_valid,
    alloc_pair,
    alloc_paths,
    table_room,
    path_valid,
    path_dist,
    path_addr,
    path_room,
    path_tag,
    busy,
    results,
    pea_flt_ed_valid,
    flt_pea_ed_ready,
    pea_flt_ed,
    pair_req,
    pair_addr,
    pair_gnt,
    pair_rvalid,
    glb_rdata,
    update_req,
    update_addr,
    update_wdata,
    update_gnt
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [HSL_GLB_ADDR_W-1:0] region_top;

  // ALLOCATION
  input wire alloc_valid;
  input wire [HSL_PAIR_CNT_W-1:0] alloc_pair;
  input wire [HSL_PAIR_PATHS_W-1:0] alloc_paths;
  output wire table_room;
  input wire path_valid;
  input wire [HSL_DIST_W-1:0] path_dist;
  input wire [HSL_GLB_ADDR_W-1:0] path_addr;
  output wire path_room;
  output wire [HSL_FLT_EDIT_TAG_W-1:0] path_tag;
  output wire busy;
  output wire [HSL_ITEM_ID_W-1:0] results;

  // RESULTS
  input wire pea_flt_ed_valid;
  output wire flt_pea_ed_ready;
  input wire [HSL_EDR_W-1:0] pea_flt_ed;

  // BUFFER CLIENTS (pair word reads and writes)
  output wire pair_req;
  output wire [HSL_GLB_ADDR_W-1:0] pair_addr;
  input wire pair_gnt;
  input wire pair_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;
  output wire update_req;
  output wire [HSL_GLB_ADDR_W-1:0] update_addr;
  output wire [HSL_DATA_W-1:0] update_wdata;
  input wire update_gnt;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer PW = HSL_PAIR_PATHS_W;
  localparam integer IW = $clog2(ENTRIES);
  localparam integer TAGS = HSL_FLT_EDIT_TAGS;
  localparam integer TW = HSL_FLT_EDIT_TAG_W;
  localparam integer EDIT_W = 16;
  localparam integer RANK_W = 5;
  localparam integer ID_W = HSL_ITEM_ID_W;

  // PAIR TABLE
  reg     [   ENTRIES-1:0] used_q;
  reg     [   ENTRIES-1:0] writing_q;
  reg     [      ID_W-1:0] entry_pair_q    [0:ENTRIES-1];
  reg     [        PW-1:0] entry_paths_q   [0:ENTRIES-1];
  reg     [        PW-1:0] entry_count_q   [0:ENTRIES-1];
  reg     [   ENTRIES-1:0] best_valid_q;
  reg     [   ENTRIES-1:0] best_overflow_q;
  reg     [    EDIT_W-1:0] best_edit_q     [0:ENTRIES-1];
  reg     [HSL_DIST_W-1:0] best_dist_q     [0:ENTRIES-1];
  reg     [    RANK_W-1:0] best_rank_q     [0:ENTRIES-1];
  reg     [        GA-1:0] best_addr_q     [0:ENTRIES-1];

  wire    [   ENTRIES-1:0] complete;
  reg     [        IW-1:0] free_index;
  reg     [        IW-1:0] complete_index;
  reg     [        IW-1:0] match_index;
  wire    [      ID_W-1:0] head_id;
  integer                  e;

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_complete
      assign complete[g] = used_q[g] && !writing_q[g] && (entry_count_q[g] == entry_paths_q[g]);
    end
  endgenerate

  // The pickers scan flops of the table, never a RAM.
  always @(*) begin
    free_index     = {IW{1'b0}};
    complete_index = {IW{1'b0}};
    match_index    = {IW{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!used_q[e]) begin
        free_index = e[IW-1:0];
      end
      if (complete[e]) begin
        complete_index = e[IW-1:0];
      end
      if (used_q[e] && (entry_pair_q[e] == head_id)) begin
        match_index = e[IW-1:0];
      end
    end
  end

  assign table_room = (used_q != {ENTRIES{1'b1}});

  // RESULT QUEUE
  wire                 head_valid;
  wire [HSL_EDR_W-1:0] head;
  wire                 head_take;
  /* verilator lint_off PINCONNECTEMPTY */
  hsl_fifo #(
      .WIDTH(HSL_EDR_W),
      .DEPTH(2)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pea_flt_ed_valid),
      .in_ready (flt_pea_ed_ready),
      .in_data  (pea_flt_ed),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_id = head[HSL_EDR_ID_LSB+:ID_W];

  // PATH TABLE
  reg     [      TAGS-1:0] tag_used_q;
  reg     [HSL_DIST_W-1:0] tag_dist_q [0:TAGS-1];
  reg     [        GA-1:0] tag_addr_q [0:TAGS-1];
  reg     [        TW-1:0] free_tag;
  integer                  t;

  always @(*) begin
    free_tag = {TW{1'b0}};
    for (t = TAGS - 1; t >= 0; t = t - 1) begin
      if (!tag_used_q[t]) begin
        free_tag = t[TW-1:0];
      end
    end
  end

  assign path_room = (tag_used_q != {TAGS{1'b1}});
  assign path_tag  = free_tag;

  always @(posedge clk) begin
    if (path_valid) begin
      tag_dist_q[free_tag] <= path_dist;
      tag_addr_q[free_tag] <= path_addr;
    end
  end

  // LOOKUP
  // A result's pair entry is found by its pair index, and its path by the
  // tag in the pair field.
  reg                   fold_valid_q;
  reg  [        IW-1:0] fold_entry_q;
  reg  [        TW-1:0] fold_tag_q;
  reg  [        GA-1:0] fold_addr_q;
  reg  [HSL_DIST_W-1:0] fold_dist_q;
  reg  [    RANK_W-1:0] fold_rank_q;
  reg  [    EDIT_W-1:0] fold_edit_q;
  reg                   fold_overflow_q;
  reg  [      ID_W-1:0] results_q;
  wire [        TW-1:0] head_tag;
  reg                   better;

  assign head_tag  = head[HSL_EDR_PAIR_LSB+:TW];
  assign head_take = head_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid_q <= 1'b0;
    end else begin
      fold_valid_q <= head_take;
    end
  end

  always @(posedge clk) begin
    if (head_take) begin
      fold_entry_q    <= match_index;
      fold_tag_q      <= head_tag;
      fold_addr_q     <= tag_addr_q[head_tag];
      fold_dist_q     <= tag_dist_q[head_tag];
      fold_rank_q     <= head[HSL_EDR_RANK_LSB+:RANK_W];
      fold_edit_q     <= head[HSL_EDR_DIST_LSB+:EDIT_W];
      fold_overflow_q <= head[HSL_EDR_OVERFLOW_BIT];
    end
  end

  // FOLD
  // Results fold one per cycle. A result reads the best that the result
  // before it wrote in the cycle before, so two results of one pair in a
  // row need no bypass.

  // Bridge order: no overflow, smaller edit distance, shorter path, lower rank.
  always @(*) begin
    if (!best_valid_q[fold_entry_q]) begin
      better = 1'b1;
    end else if (fold_overflow_q != best_overflow_q[fold_entry_q]) begin
      better = !fold_overflow_q;
    end else if (!fold_overflow_q && (fold_edit_q != best_edit_q[fold_entry_q])) begin
      better = fold_edit_q < best_edit_q[fold_entry_q];
    end else if (fold_dist_q != best_dist_q[fold_entry_q]) begin
      better = fold_dist_q < best_dist_q[fold_entry_q];
    end else begin
      better = fold_rank_q < best_rank_q[fold_entry_q];
    end
  end

  // PAIR WRITER
  // Complete entries are read back to back on one client and written back
  // on another as their words return. A read holds a slot from its pick
  // until its write is granted, so every returning word finds room.
  localparam integer SLOTS = HSL_GLB_RD_LAT + 2;
  localparam integer SLOT_W = $clog2(SLOTS + 1);
  localparam integer UPDATE_W = IW + HSL_DATA_W;

  reg                        read_valid_q;
  reg  [             IW-1:0] read_entry_q;
  reg  [         SLOT_W-1:0] slots_used_q;
  wire                       read_pick;
  wire                       read_load;
  wire [             IW-1:0] merge_entry;
  wire                       update_valid;
  wire [       UPDATE_W-1:0] update;
  wire [             IW-1:0] update_entry;
  reg  [     HSL_DATA_W-1:0] merged;
  wire                       update_done;
  wire                       merge_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       merge_in_ready;
  wire                       update_in_ready;
  wire [$clog2(SLOTS+1)-1:0] merge_count;
  wire [$clog2(SLOTS+1)-1:0] update_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_load = !read_valid_q || pair_gnt;
  assign read_pick = read_load && (complete != {ENTRIES{1'b0}}) &&
      (slots_used_q < SLOTS[SLOT_W-1:0]);
  assign update_done = update_valid && update_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_entry_q <= {IW{1'b0}};
      slots_used_q <= {SLOT_W{1'b0}};
    end else begin
      if (read_load) begin
        read_valid_q <= read_pick;
      end
      if (read_pick) begin
        read_entry_q <= complete_index;
      end
      if (read_pick && !update_done) begin
        slots_used_q <= slots_used_q + 1'b1;
      end else if (!read_pick && update_done) begin
        slots_used_q <= slots_used_q - 1'b1;
      end
    end
  end

  hsl_fifo #(
      .WIDTH(IW),
      .DEPTH(SLOTS)
  ) u_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pair_req && pair_gnt),
      .in_ready (merge_in_ready),
      .in_data  (read_entry_q),
      .out_valid(merge_valid),
      .out_ready(pair_rvalid),
      .out_data (merge_entry),
      .count    (merge_count)
  );

  always @(*) begin
    merged = glb_rdata;
    merged[HSL_FLT_PW_BEST_VALID_BIT] = best_valid_q[merge_entry];
    merged[HSL_FLT_PW_BEST_OVERFLOW_BIT] = best_overflow_q[merge_entry];
    merged[HSL_FLT_PW_BEST_EDIT_LSB+:EDIT_W] = best_edit_q[merge_entry];
    merged[HSL_FLT_PW_BEST_DIST_LSB+:HSL_DIST_W] = best_dist_q[merge_entry];
    merged[HSL_FLT_PW_BEST_RANK_LSB+:RANK_W] = best_rank_q[merge_entry];
    merged[HSL_FLT_PW_BEST_ADDR_LSB+:GA] = best_addr_q[merge_entry];
  end

  hsl_fifo #(
      .WIDTH(UPDATE_W),
      .DEPTH(SLOTS)
  ) u_updates (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pair_rvalid && merge_valid),
      .in_ready (update_in_ready),
      .in_data  ({merge_entry, merged}),
      .out_valid(update_valid),
      .out_ready(update_gnt),
      .out_data (update),
      .count    (update_count)
  );

  assign update_entry = update[HSL_DATA_W+:IW];
  assign pair_req = read_valid_q;
  assign pair_addr = region_top - 16'd1 - entry_pair_q[read_entry_q];
  assign update_req = update_valid;
  assign update_addr = region_top - 16'd1 - entry_pair_q[update_entry];
  assign update_wdata = update[0+:HSL_DATA_W];

  // TABLE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q          <= {ENTRIES{1'b0}};
      writing_q       <= {ENTRIES{1'b0}};
      best_valid_q    <= {ENTRIES{1'b0}};
      best_overflow_q <= {ENTRIES{1'b0}};
      results_q       <= {ID_W{1'b0}};
      tag_used_q      <= {TAGS{1'b0}};
      for (e = 0; e < ENTRIES; e = e + 1) begin
        entry_count_q[e] <= {PW{1'b0}};
      end
    end else begin
      if (start) begin
        results_q <= {ID_W{1'b0}};
      end

      if (alloc_valid) begin
        used_q[free_index]        <= 1'b1;
        best_valid_q[free_index]  <= 1'b0;
        entry_count_q[free_index] <= {PW{1'b0}};
      end

      if (path_valid) begin
        tag_used_q[free_tag] <= 1'b1;
      end

      if (fold_valid_q) begin
        tag_used_q[fold_tag_q] <= 1'b0;
        results_q <= results_q + 1'b1;
        entry_count_q[fold_entry_q] <= entry_count_q[fold_entry_q] + 1'b1;
        if (better) begin
          best_valid_q[fold_entry_q]    <= 1'b1;
          best_overflow_q[fold_entry_q] <= fold_overflow_q;
        end
      end

      if (read_pick) begin
        writing_q[complete_index] <= 1'b1;
      end
      if (update_done) begin
        used_q[update_entry]    <= 1'b0;
        writing_q[update_entry] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      entry_pair_q[free_index]  <= alloc_pair;
      entry_paths_q[free_index] <= alloc_paths;
    end
    if (fold_valid_q && better) begin
      best_edit_q[fold_entry_q] <= fold_edit_q;
      best_dist_q[fold_entry_q] <= fold_dist_q;
      best_rank_q[fold_entry_q] <= fold_rank_q;
      best_addr_q[fold_entry_q] <= fold_addr_q;
    end
  end

  assign results = results_q;
  assign busy = (used_q != {ENTRIES{1'b0}}) || (tag_used_q != {TAGS{1'b0}}) || head_valid ||
      fold_valid_q;

endmodule

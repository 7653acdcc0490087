// The edit-distance result fold and a faulty copy of it, compared on legal inputs.
module flt_fold_rank #(
    parameter integer ENTRIES = 2,
    parameter integer IDS = 4,  // pair indices in use
    parameter integer PATHS = 4  // paths in flight
) (
    clk,
    start,
    region_top,
    alloc_valid,
    alloc_pair,
    alloc_paths,
    path_valid,
    path_dist,
    path_addr,
    pea_flt_ed_valid,
    pea_flt_ed,
    pair_gnt,
    pair_rvalid,
    glb_rdata,
    update_gnt
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire start;
  input wire [HSL_GLB_ADDR_W-1:0] region_top;
  input wire alloc_valid;
  input wire [HSL_PAIR_CNT_W-1:0] alloc_pair;
  input wire [HSL_PAIR_PATHS_W-1:0] alloc_paths;
  input wire path_valid;
  input wire [HSL_DIST_W-1:0] path_dist;
  input wire [HSL_GLB_ADDR_W-1:0] path_addr;
  input wire pea_flt_ed_valid;
  input wire [HSL_EDR_W-1:0] pea_flt_ed;
  input wire pair_gnt;
  input wire pair_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;
  input wire update_gnt;

  localparam integer RANKS = 1 << HSL_ITEM_RANK_W;

  // RESET
  reg rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // BOTH COPIES
  wire                          gold_table_room;
  wire                          gold_path_room;
  wire [HSL_FLT_EDIT_TAG_W-1:0] gold_path_tag;
  wire                          gold_busy;
  wire [     HSL_ITEM_ID_W-1:0] gold_results;
  wire                          gold_ed_ready;
  wire                          gold_pair_req;
  wire [    HSL_GLB_ADDR_W-1:0] gold_pair_addr;
  wire                          gold_update_req;
  wire [    HSL_GLB_ADDR_W-1:0] gold_update_addr;
  wire [        HSL_DATA_W-1:0] gold_update_wdata;
  wire                          gate_table_room;
  wire                          gate_path_room;
  wire [HSL_FLT_EDIT_TAG_W-1:0] gate_path_tag;
  wire                          gate_busy;
  wire [     HSL_ITEM_ID_W-1:0] gate_results;
  wire                          gate_ed_ready;
  wire                          gate_pair_req;
  wire [    HSL_GLB_ADDR_W-1:0] gate_pair_addr;
  wire                          gate_update_req;
  wire [    HSL_GLB_ADDR_W-1:0] gate_update_addr;
  wire [        HSL_DATA_W-1:0] gate_update_wdata;

  hsl_flt_edit_fold #(
      .ENTRIES(ENTRIES)
  ) u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .region_top      (region_top),
      .alloc_valid     (alloc_valid),
      .alloc_pair      (alloc_pair),
      .alloc_paths     (alloc_paths),
      .table_room      (gold_table_room),
      .path_valid      (path_valid),
      .path_dist       (path_dist),
      .path_addr       (path_addr),
      .path_room       (gold_path_room),
      .path_tag        (gold_path_tag),
      .busy            (gold_busy),
      .results         (gold_results),
      .pea_flt_ed_valid(pea_flt_ed_valid),
      .flt_pea_ed_ready(gold_ed_ready),
      .pea_flt_ed      (pea_flt_ed),
      .pair_req        (gold_pair_req),
      .pair_addr       (gold_pair_addr),
      .pair_gnt        (pair_gnt),
      .pair_rvalid     (pair_rvalid),
      .glb_rdata       (glb_rdata),
      .update_req      (gold_update_req),
      .update_addr     (gold_update_addr),
      .update_wdata    (gold_update_wdata),
      .update_gnt      (update_gnt)
  );

  hsl_flt_edit_fold_mutant #(
      .ENTRIES(ENTRIES)
  ) u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .region_top      (region_top),
      .alloc_valid     (alloc_valid),
      .alloc_pair      (alloc_pair),
      .alloc_paths     (alloc_paths),
      .table_room      (gate_table_room),
      .path_valid      (path_valid),
      .path_dist       (path_dist),
      .path_addr       (path_addr),
      .path_room       (gate_path_room),
      .path_tag        (gate_path_tag),
      .busy            (gate_busy),
      .results         (gate_results),
      .pea_flt_ed_valid(pea_flt_ed_valid),
      .flt_pea_ed_ready(gate_ed_ready),
      .pea_flt_ed      (pea_flt_ed),
      .pair_req        (gate_pair_req),
      .pair_addr       (gate_pair_addr),
      .pair_gnt        (pair_gnt),
      .pair_rvalid     (pair_rvalid),
      .glb_rdata       (glb_rdata),
      .update_req      (gate_update_req),
      .update_addr     (gate_update_addr),
      .update_wdata    (gate_update_wdata),
      .update_gnt      (update_gnt)
  );

  // PAIRS SEEN BY THE INPUTS
  // Every pair index allocated since the fold was last idle, with the
  // results taken for it and the set of their ranks.
  wire result_take = pea_flt_ed_valid && gold_ed_ready;
  wire [HSL_ITEM_ID_W-1:0] result_pair = pea_flt_ed[HSL_EDR_ID_LSB+:HSL_ITEM_ID_W];
  wire [HSL_ITEM_RANK_W-1:0] result_rank = pea_flt_ed[HSL_EDR_RANK_LSB+:HSL_ITEM_RANK_W];
  reg [IDS-1:0] live_q;
  reg [HSL_PAIR_PATHS_W-1:0] paths_q[0:IDS-1];
  reg [HSL_PAIR_PATHS_W-1:0] taken_q[0:IDS-1];
  reg [RANKS-1:0] ranks_q[0:IDS-1];
  integer id;

  initial begin
    live_q = {IDS{1'b0}};
    for (id = 0; id < IDS; id = id + 1) begin
      paths_q[id] = {HSL_PAIR_PATHS_W{1'b0}};
      taken_q[id] = {HSL_PAIR_PATHS_W{1'b0}};
      ranks_q[id] = {RANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (id = 0; id < IDS; id = id + 1) begin
      if (!gold_busy) begin
        live_q[id]  <= 1'b0;
        taken_q[id] <= {HSL_PAIR_PATHS_W{1'b0}};
        ranks_q[id] <= {RANKS{1'b0}};
      end
      if (result_take && result_pair == id) begin
        taken_q[id] <= taken_q[id] + 1'b1;
        ranks_q[id] <= ranks_q[id] | ({{(RANKS - 1) {1'b0}}, 1'b1} << result_rank);
      end
      if (alloc_valid && alloc_pair == id) begin
        live_q[id]  <= 1'b1;
        paths_q[id] <= alloc_paths;
        taken_q[id] <= {HSL_PAIR_PATHS_W{1'b0}};
        ranks_q[id] <= {RANKS{1'b0}};
      end
    end
  end

  // PATHS IN FLIGHT
  wire [HSL_FLT_EDIT_TAG_W-1:0] result_tag = pea_flt_ed[HSL_EDR_PAIR_LSB+:HSL_FLT_EDIT_TAG_W];
  reg  [             PATHS-1:0] path_live_q;

  initial path_live_q = {PATHS{1'b0}};

  always @(posedge clk) begin
    for (id = 0; id < PATHS; id = id + 1) begin
      if (result_take && result_tag == id) path_live_q[id] <= 1'b0;
      if (path_valid && gold_path_tag == id) path_live_q[id] <= 1'b1;
    end
  end

  // LEGAL INPUTS
  // The edit-distance unit allocates within the room shown, gives each pair
  // of a tile its own index and ends a tile only when the fold is idle. A
  // result names a path in flight, each path of a pair returns one result,
  // and the paths of a pair have distinct ranks, which is the invariant
  // a_rank_once of the filter checker.
  always @(*) begin
    if (rst_n) begin
      if (alloc_valid) begin
        assume (gold_table_room);
        assume (alloc_pair < IDS);
        assume (!live_q[alloc_pair]);
      end
      if (path_valid) begin
        assume (gold_path_room);
        assume (gold_path_tag < PATHS);
      end
      if (result_take) begin
        assume (result_tag < PATHS);
        assume (path_live_q[result_tag]);
        assume (result_pair < IDS);
        assume (live_q[result_pair]);
        assume (taken_q[result_pair] < paths_q[result_pair]);
        assume (!ranks_q[result_pair][result_rank]);
      end
    end
  end

  // SAME OUTPUTS
  wire [HSL_DATA_W+2*HSL_GLB_ADDR_W+HSL_ITEM_ID_W+HSL_FLT_EDIT_TAG_W+5:0] gold_out = {
    gold_table_room,
    gold_path_room,
    gold_path_tag,
    gold_busy,
    gold_results,
    gold_ed_ready,
    gold_pair_req,
    gold_pair_addr,
    gold_update_req,
    gold_update_addr,
    gold_update_wdata
  };
  wire [HSL_DATA_W+2*HSL_GLB_ADDR_W+HSL_ITEM_ID_W+HSL_FLT_EDIT_TAG_W+5:0] gate_out = {
    gate_table_room,
    gate_path_room,
    gate_path_tag,
    gate_busy,
    gate_results,
    gate_ed_ready,
    gate_pair_req,
    gate_pair_addr,
    gate_update_req,
    gate_update_addr,
    gate_update_wdata
  };

  always @(*) begin
    if (rst_n) assert (gate_out == gold_out);
  end

endmodule

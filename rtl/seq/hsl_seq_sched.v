// Row scheduler: ready queue, row placement and item hand-over to the PE rows.
module hsl_seq_sched #(
    parameter integer ROWS = 16
) (
    clk,
    rst_n,
    flt_seq_item_valid,
    seq_flt_item_ready,
    flt_seq_item,
    seq_pea_item_valid,
    pea_seq_item_ready,
    seq_pea_item,
    pea_seq_row_busy,
    item_req_valid,
    item_req_mode,
    item_grant,
    item_pending,
    item_issue,
    query_cmd_valid,
    query_cmd_ready,
    query_cmd_rows,
    query_cmd_slot,
    query_cmd_item,
    path_cmd_valid,
    path_cmd_ready,
    path_cmd_rows,
    path_cmd_slot,
    path_cmd_item,
    query_done_valid,
    query_done_rows,
    path_done_valid,
    path_done_rows,
    idle
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  // ITEMS FROM THE FILTER
  input wire flt_seq_item_valid;
  output wire seq_flt_item_ready;
  input wire [HSL_ITEM_W-1:0] flt_seq_item;

  // ITEMS TO THE ROWS
  output wire [ROWS-1:0] seq_pea_item_valid;
  input wire [ROWS-1:0] pea_seq_item_ready;
  output wire [HSL_ITEM_W-1:0] seq_pea_item;
  input wire [ROWS-1:0] pea_seq_row_busy;

  // MODE
  output wire item_req_valid;
  output wire [HSL_MODE_W-1:0] item_req_mode;
  input wire item_grant;
  output wire item_pending;
  output wire item_issue;

  // FEEDER COMMANDS
  output wire query_cmd_valid;
  input wire query_cmd_ready;
  output wire [ROWS-1:0] query_cmd_rows;
  output wire query_cmd_slot;
  output wire [HSL_ITEM_W-1:0] query_cmd_item;
  output wire path_cmd_valid;
  input wire path_cmd_ready;
  output wire [ROWS-1:0] path_cmd_rows;
  output wire path_cmd_slot;
  output wire [HSL_ITEM_W-1:0] path_cmd_item;
  input wire query_done_valid;
  input wire [ROWS-1:0] query_done_rows;
  input wire path_done_valid;
  input wire [ROWS-1:0] path_done_rows;

  output wire idle;

  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer FIXED_DEPTH = 2;  // bubble paths queued per row
  localparam integer RANK_W = HSL_ITEM_PAIR_LSB - HSL_ITEM_RANK_LSB;
  localparam integer BLOCK_W = HSL_ITEM_RANK_LSB - HSL_ITEM_ROWS_LSB;

  genvar r;

  // PRIORITY PICK
  // The lowest set row of a mask, with a flag for an empty mask in the top bit.
  function [ROW_W:0] pick_lowest;
    input [ROWS-1:0] mask;
    integer n;
    begin
      pick_lowest = {(ROW_W + 1) {1'b0}};
      for (n = ROWS - 1; n >= 0; n = n - 1) begin
        if (mask[n]) begin
          pick_lowest = {1'b1, n[ROW_W-1:0]};
        end
      end
    end
  endfunction

  // INTAKE
  wire in_valid;
  wire in_ready;
  wire [HSL_ITEM_W-1:0] in_item;

  hsl_skid #(
      .WIDTH(HSL_ITEM_W)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flt_seq_item_valid),
      .in_ready (seq_flt_item_ready),
      .in_data  (flt_seq_item),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data (in_item)
  );

  // ROW WITHIN THE BLOCK
  // The paths of a bubble arrive in rank order, so each one takes the row
  // after the previous one's and wraps at the end of the block. Rank 0
  // starts at the block's first row.
  wire [RANK_W-1:0] in_rank;
  wire [BLOCK_W-1:0] in_block;
  wire [HSL_ROW_ID_W-1:0] in_first;
  wire in_fixed;
  wire in_rank_first;
  reg [BLOCK_W-1:0] wave_q;
  wire [BLOCK_W-1:0] wave_next;
  wire [BLOCK_W-1:0] wave_now;
  wire fixed_push;
  wire fixed_ready;
  wire open_push;
  wire open_ready;

  assign in_rank = in_item[HSL_ITEM_RANK_LSB+:RANK_W];
  assign in_block = in_item[HSL_ITEM_ROWS_LSB+:BLOCK_W];
  assign in_first = in_item[HSL_ITEM_FIRST_ROW_LSB+:HSL_ROW_ID_W];
  assign in_fixed = in_item[HSL_ITEM_EDIT_BIT] && (in_block != {BLOCK_W{1'b0}});
  assign in_rank_first = (in_rank == {RANK_W{1'b0}});
  assign wave_next = (wave_q + 1'b1 == in_block) ? {BLOCK_W{1'b0}} : wave_q + 1'b1;
  assign wave_now = in_rank_first ? {BLOCK_W{1'b0}} : wave_next;

  // The block wraps past the last row to row 0, so only the row bits of the sum are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_ROW_ID_W-1:0] in_row_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_W-1:0] in_row;

  assign in_row_full = in_first + wave_now[HSL_ROW_ID_W-1:0];
  assign in_row = in_row_full[ROW_W-1:0];

  assign in_ready = in_fixed ? fixed_ready : open_ready;
  assign fixed_push = in_valid && in_fixed;
  assign open_push = in_valid && !in_fixed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wave_q <= {BLOCK_W{1'b0}};
    end else if (fixed_push && fixed_ready) begin
      wave_q <= wave_now;
    end
  end

  // READY QUEUES
  // Every row has its own short queue of bubble paths, and every other item
  // waits in one shared queue and takes any row. A path starts on its block
  // row but may be taken over by an idle row.
  wire [ROWS-1:0] fixed_valid;
  wire [ROWS-1:0] fixed_place;
  wire [ROW_W-1:0] steal_row;
  wire steal_fire;
  wire [ROWS-1:0] fixed_room;
  wire [HSL_ITEM_W-1:0] fixed_item[0:ROWS-1];
  wire open_valid;
  wire open_take;
  wire [HSL_ITEM_W-1:0] open_item;

  assign fixed_ready = fixed_room[in_row];

  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_fixed
      /* verilator lint_off PINCONNECTEMPTY */
      hsl_fifo #(
          .WIDTH(HSL_ITEM_W),
          .DEPTH(FIXED_DEPTH)
      ) u_fixed_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (fixed_push && (in_row == r)),
          .in_ready (fixed_room[r]),
          .in_data  (in_item),
          .out_valid(fixed_valid[r]),
          .out_ready(fixed_place[r] || (steal_fire && (steal_row == r))),
          .out_data (fixed_item[r]),
          .count    ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  hsl_fifo #(
      .WIDTH(HSL_ITEM_W),
      .DEPTH(ROWS)
  ) u_open_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (open_push),
      .in_ready (open_ready),
      .in_data  (in_item),
      .out_valid(open_valid),
      .out_ready(open_take),
      .out_data (open_item),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */


  // ROW STATE
  // Each row fills its two sequence slots alternately, and the row reads
  // them in the same order, so the slot being filled is never the one in use.
  reg  [      ROWS-1:0] pend_q;
  reg  [      ROWS-1:0] fill_slot_q;
  reg  [      ROWS-1:0] query_need_q;
  reg  [      ROWS-1:0] query_busy_q;
  reg  [      ROWS-1:0] path_need_q;
  reg  [      ROWS-1:0] path_busy_q;
  reg  [HSL_ITEM_W-1:0] row_item_q   [0:ROWS-1];

  wire [      ROWS-1:0] loaded;
  wire [      ROWS-1:0] open_rows;
  wire [      ROWS-1:0] idle_rows;

  assign loaded    = pend_q & ~query_need_q & ~path_need_q;
  assign open_rows = ~pend_q;
  assign idle_rows = ~pend_q & ~pea_seq_row_busy;

  // PLACEMENT
  // Every row whose path is queued and whose second slot is free takes the
  // path, and one other item can be placed in the same cycle. That item goes
  // to a row with no path queued, an idle one first and otherwise the second
  // slot of a busy one.
  wire [ROWS-1:0] open_idle;
  wire [ROWS-1:0] open_busy;
  wire [ROW_W:0] idle_found;
  wire [ROW_W:0] busy_found;
  wire [ROW_W-1:0] idle_pick;
  wire [ROW_W-1:0] open_pick;
  wire open_any;
  wire open_place;

  assign fixed_place = fixed_valid & open_rows;
  assign open_idle = idle_rows & ~fixed_valid;
  assign open_busy = open_rows & ~fixed_valid;

  assign idle_found = pick_lowest(open_idle);
  assign busy_found = pick_lowest(open_busy);
  assign idle_pick = idle_found[ROW_W-1:0];
  assign open_pick = idle_found[ROW_W] ? idle_pick : busy_found[ROW_W-1:0];
  assign open_any = busy_found[ROW_W];
  assign open_place = open_valid && open_any;
  assign open_take = open_place;

  // FEEDER COMMANDS
  // The query gap of a bubble is written once to every row waiting for the
  // same query range in the same slot.
  wire [ROW_W:0] query_found;
  wire [ROW_W:0] path_found;
  wire [ROW_W-1:0] query_pick;
  wire [ROW_W-1:0] path_pick;
  wire query_any;
  wire path_any;
  wire [ROWS-1:0] query_todo;
  wire [ROWS-1:0] path_todo;

  assign query_todo  = query_need_q & ~query_busy_q;
  assign path_todo   = path_need_q & ~path_busy_q;
  assign query_found = pick_lowest(query_todo);
  assign path_found  = pick_lowest(path_todo);
  assign query_pick  = query_found[ROW_W-1:0];
  assign query_any   = query_found[ROW_W];
  assign path_pick   = path_found[ROW_W-1:0];
  assign path_any    = path_found[ROW_W];

  wire [HSL_ITEM_W-1:0] query_item;
  wire [ROWS-1:0] query_group;

  assign query_item = row_item_q[query_pick];

  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_group
      assign query_group[r] = query_todo[r] && (fill_slot_q[r] == fill_slot_q[query_pick]) &&
          (row_item_q[r][HSL_ITEM_Q_START_LSB+:HSL_QPOS_W+HSL_ITEM_LEN_W] ==
           query_item[HSL_ITEM_Q_START_LSB+:HSL_QPOS_W+HSL_ITEM_LEN_W]) &&
          (row_item_q[r][HSL_ITEM_SLOT_LSB+:HSL_SLOT_W+1] ==
           query_item[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W+1]);
    end
  endgenerate

  wire query_fire;
  wire path_fire;
  wire [ROWS-1:0] path_onehot;

  assign query_cmd_valid = query_any;
  assign query_cmd_rows = query_group;
  assign query_cmd_slot = fill_slot_q[query_pick];
  assign query_cmd_item = query_item;
  assign query_fire = query_cmd_valid && query_cmd_ready;

  assign path_onehot = {{(ROWS - 1) {1'b0}}, 1'b1} << path_pick;
  assign path_cmd_valid = path_any;
  assign path_cmd_rows = path_onehot;
  assign path_cmd_slot = fill_slot_q[path_pick];
  assign path_cmd_item = row_item_q[path_pick];
  assign path_fire = path_cmd_valid && path_cmd_ready;

  // HAND-OVER
  // A row is offered its item only while it shows ready, and the offer is
  // registered, so the hand-over completes in the cycle after the pick.
  reg  [      ROWS-1:0] offer_q;
  reg  [HSL_ITEM_W-1:0] offer_item_q;
  wire [       ROW_W:0] offer_found;
  wire [     ROW_W-1:0] offer_pick;
  wire                  offer_any;
  wire [      ROWS-1:0] offer_ok;
  wire                  offer_fire;
  wire                  offer_free;
  wire [HSL_ITEM_W-1:0] offer_item;
  wire                  pick_fire;

  assign offer_fire = |(offer_q & pea_seq_item_ready);
  assign offer_free = (offer_q == {ROWS{1'b0}}) || offer_fire;
  assign offer_ok = loaded & pea_seq_item_ready & ~offer_q;

  assign offer_found = pick_lowest(offer_ok);
  assign offer_pick = offer_found[ROW_W-1:0];
  assign offer_any = offer_found[ROW_W];

  assign offer_item = row_item_q[offer_pick];
  assign item_req_valid = offer_any && offer_free;
  assign item_req_mode = offer_item[HSL_ITEM_EDIT_BIT] ? HSL_MODE_EDIT : HSL_MODE_ALIGN;
  assign pick_fire = item_req_valid && item_grant;
  assign item_pending = (offer_q != {ROWS{1'b0}});
  assign item_issue = offer_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q      <= {ROWS{1'b0}};
      offer_item_q <= {HSL_ITEM_W{1'b0}};
    end else begin
      if (pick_fire) begin
        offer_q      <= {{(ROWS - 1) {1'b0}}, 1'b1} << offer_pick;
        offer_item_q <= offer_item;
      end else if (offer_fire) begin
        offer_q <= {ROWS{1'b0}};
      end
    end
  end

  assign seq_pea_item_valid = offer_q;
  assign seq_pea_item = offer_item_q;

  // TAKE-OVER
  // When the shared queue places nothing on an idle row, the lowest idle row
  // takes over a path waiting behind a taken second slot, or else an
  // edit-distance item waiting in the second slot of a busy row. An item
  // whose feed is in flight, or starts in this cycle, stays, because the
  // feeder still writes into the old row's slot. An alignment item stays as
  // well, because traceback needs every row's ends in item order, and the
  // idle row may already have ended a later item.
  wire [ROWS-1:0] steal_from;
  wire [ROWS-1:0] move_from;
  wire [ROWS-1:0] feed_start;
  wire [ROWS-1:0] row_edit;
  wire [ROW_W:0] steal_found;
  wire [ROW_W:0] move_found;
  wire [ROW_W-1:0] move_row;
  wire steal_any;
  wire move_any;
  wire take_free;
  wire move_fire;
  wire [HSL_ITEM_W-1:0] take_item;

  assign steal_from = fixed_valid & ~open_rows;
  assign feed_start = (query_fire ? query_group : {ROWS{1'b0}}) |
      (path_fire ? path_onehot : {ROWS{1'b0}});
  assign move_from = pend_q & row_edit & pea_seq_row_busy & ~pea_seq_item_ready & ~offer_q &
      ~query_busy_q & ~path_busy_q & ~feed_start;

  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_edit
      assign row_edit[r] = row_item_q[r][HSL_ITEM_EDIT_BIT];
    end
  endgenerate

  assign steal_found = pick_lowest(steal_from);
  assign move_found  = pick_lowest(move_from);
  assign steal_row   = steal_found[ROW_W-1:0];
  assign steal_any   = steal_found[ROW_W];
  assign move_row    = move_found[ROW_W-1:0];
  assign move_any    = move_found[ROW_W];

  assign take_free  = (open_idle != {ROWS{1'b0}}) && !open_place;
  assign steal_fire = take_free && steal_any;
  assign move_fire  = take_free && !steal_any && move_any;
  assign take_item  = steal_any ? fixed_item[steal_row] : row_item_q[move_row];

  // ROW STATE UPDATE
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire placed_here;
      wire picked_here;

      wire taken_here;
      wire moved_away;

      assign taken_here  = (steal_fire || move_fire) && (idle_pick == r);
      assign placed_here = fixed_place[r] || (open_place && (open_pick == r)) || taken_here;
      assign picked_here = pick_fire && (offer_pick == r);
      assign moved_away  = move_fire && (move_row == r);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q[r]       <= 1'b0;
          fill_slot_q[r]  <= 1'b0;
          query_need_q[r] <= 1'b0;
          query_busy_q[r] <= 1'b0;
          path_need_q[r]  <= 1'b0;
          path_busy_q[r]  <= 1'b0;
        end else begin
          if (placed_here) begin
            pend_q[r]       <= 1'b1;
            query_need_q[r] <= 1'b1;
            path_need_q[r]  <= 1'b1;
          end else if (picked_here) begin
            pend_q[r]      <= 1'b0;
            fill_slot_q[r] <= !fill_slot_q[r];
          end else if (moved_away) begin
            pend_q[r]       <= 1'b0;
            query_need_q[r] <= 1'b0;
            path_need_q[r]  <= 1'b0;
          end

          if (query_fire && query_group[r]) begin
            query_busy_q[r] <= 1'b1;
          end
          if (query_done_valid && query_done_rows[r]) begin
            query_busy_q[r] <= 1'b0;
            query_need_q[r] <= 1'b0;
          end

          if (path_fire && path_onehot[r]) begin
            path_busy_q[r] <= 1'b1;
          end
          if (path_done_valid && path_done_rows[r]) begin
            path_busy_q[r] <= 1'b0;
            path_need_q[r] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (placed_here) begin
          row_item_q[r] <= fixed_place[r] ? fixed_item[r] : taken_here ? take_item : open_item;
        end
      end
    end
  endgenerate

  // Every item taken from the filter has been handed to a row.
  assign idle = !in_valid && (fixed_valid == {ROWS{1'b0}}) && !open_valid && (pend_q == {ROWS{1'b0}}) &&
      (offer_q == {ROWS{1'b0}});

endmodule

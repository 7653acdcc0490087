// Bound assertions for traceback.
module hsl_tbk_chk #(
    parameter int ROWS = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic [     251:0] seq_xcmd,
    input logic              seq_tbk_cmd_valid,
    input logic              tbk_seq_cmd_ready,
    input logic              tbk_seq_done_valid,
    input logic              seq_tbk_done_ready,
    input logic [  ROWS-1:0] pea_tbk_end_valid,
    input logic [  ROWS-1:0] tbk_pea_end_ready,
    input logic [78*ROWS-1:0] pea_tbk_end,
    input logic              tbk_flt_run_valid,
    input logic              flt_tbk_run_ready,
    input logic [      99:0] tbk_flt_run,
    input logic              tbk_flt_pen_valid,
    input logic              flt_tbk_pen_ready,
    input logic [      48:0] tbk_flt_pen,
    input logic              item_take,
    input logic [      77:0] pick_end,
    input logic              release_q,
    input logic              align_open_q,
    input logic              release_done,
    input logic              walkers_idle
);

  localparam logic [2:0] OP_ALIGN = 3'd3;

  // ROW ENDS
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    a_end_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        pea_tbk_end_valid[r] && !tbk_pea_end_ready[r] |=>
        pea_tbk_end_valid[r] && $stable(pea_tbk_end[r*78+:78]));
  end

  // OUTPUT STREAMS
  // RELEASE drops a run that the filter has not taken, because its tile has ended.
  a_run_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbk_flt_run_valid && !flt_tbk_run_ready |=>
      (tbk_flt_run_valid && $stable(tbk_flt_run)) || release_q);

  a_run_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbk_flt_run_valid |-> tbk_flt_run[31:4] != 28'd0);

  // The second run is absent when its length is 0, and it never continues
  // the first or ends the tile.
  a_second_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbk_flt_run_valid && tbk_flt_run[81:54] != 28'd0 |->
      tbk_flt_run[53:50] inside {4'd1, 4'd2, 4'd7, 4'd8} && tbk_flt_run[53:50] != tbk_flt_run[3:0] &&
      !tbk_flt_run[99] && !tbk_flt_run[49]);

  c_two_runs :
  cover property (@(posedge clk) disable iff (!rst_n)
      tbk_flt_run_valid && flt_tbk_run_ready && tbk_flt_run[81:54] != 28'd0);

  a_run_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbk_flt_run_valid |-> tbk_flt_run[3:0] inside {4'd1, 4'd2, 4'd7, 4'd8});

  a_pen_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbk_flt_pen_valid && !flt_tbk_pen_ready |=>
      (tbk_flt_pen_valid && $stable(tbk_flt_pen)) || release_q);

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbk_seq_done_valid && !seq_tbk_done_ready |=> tbk_seq_done_valid);

  // Penalties leave in item order from 0 after each ALIGN.
  logic [15:0] next_pen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_pen_q <= 16'd0;
    end else if (seq_tbk_cmd_valid && tbk_seq_cmd_ready && seq_xcmd[2:0] == OP_ALIGN) begin
      next_pen_q <= 16'd0;
    end else if (tbk_flt_pen_valid && flt_tbk_pen_ready) begin
      next_pen_q <= next_pen_q + 16'd1;
    end
  end

  a_pen_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbk_flt_pen_valid |-> tbk_flt_pen[15:0] == next_pen_q);

  // ITEM DISPATCH
  // Walkers take items in any order, but never one that has been merged.
  a_item_not_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_take && !release_q |-> pick_end[15:0] >= next_pen_q);

  a_take_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) item_take |-> align_open_q || release_q);

  // RELEASE
  a_release_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_done |-> pea_tbk_end_valid == '0 && walkers_idle);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({tbk_seq_cmd_ready, tbk_seq_done_valid, tbk_pea_end_ready, tbk_flt_run_valid,
                   tbk_flt_pen_valid}));

  c_release_mid_tile :
  cover property (@(posedge clk) disable iff (!rst_n) release_done);

endmodule

bind hsl_tbk hsl_tbk_chk #(
    .ROWS(ROWS)
) u_hsl_tbk_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_xcmd           (seq_xcmd),
    .seq_tbk_cmd_valid  (seq_tbk_cmd_valid),
    .tbk_seq_cmd_ready  (tbk_seq_cmd_ready),
    .tbk_seq_done_valid (tbk_seq_done_valid),
    .seq_tbk_done_ready (seq_tbk_done_ready),
    .pea_tbk_end_valid  (pea_tbk_end_valid),
    .tbk_pea_end_ready  (tbk_pea_end_ready),
    .pea_tbk_end        (pea_tbk_end),
    .tbk_flt_run_valid  (tbk_flt_run_valid),
    .flt_tbk_run_ready  (flt_tbk_run_ready),
    .tbk_flt_run        (tbk_flt_run),
    .tbk_flt_pen_valid  (tbk_flt_pen_valid),
    .flt_tbk_pen_ready  (flt_tbk_pen_ready),
    .tbk_flt_pen        (tbk_flt_pen),
    .item_take          (item_take),
    .pick_end           (pick_end),
    .release_q          (release_q),
    .align_open_q       (align_open_q),
    .release_done       (release_done),
    .walkers_idle       (walkers_idle)
);

// Bound assertions for the traceback merger.
module hsl_tbk_merge_chk #(
    parameter int WALKERS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 discard,
    input logic                 clear,
    input logic [  WALKERS-1:0] in_valid,
    input logic [  WALKERS-1:0] in_ready,
    input logic [WALKERS*49-1:0] in_runs,
    input logic [WALKERS*16-1:0] in_item,
    input logic                 run_valid,
    input logic                 run_ready,
    input logic [         99:0] run
);

  // ITEM ORDER
  // The checker counts ended items itself and keeps the item of the last run
  // that left. Items are taken in order and their runs leave in order.
  logic [15:0] next_item;
  logic [15:0] last_out;
  logic        taken_end;
  logic        second_used;

  always_comb begin
    taken_end = 1'b0;
    for (int w = 0; w < WALKERS; w++) begin
      if (in_valid[w] && in_ready[w]) taken_end = in_runs[w*49+48];
    end
  end

  assign second_used = run[54+:28] != 28'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_item <= '0;
      last_out  <= '0;
    end else if (clear) begin
      next_item <= '0;
      last_out  <= '0;
    end else begin
      if (taken_end) next_item <= next_item + 16'd1;
      if (run_valid && run_ready) last_out <= second_used ? run[82+:16] : run[32+:16];
    end
  end

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready));

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (in_ready & ~in_valid) == '0);

  for (genvar w = 0; w < WALKERS; w++) begin : g_take
    a_take_next_item :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_ready[w] |-> in_item[w*16+:16] == next_item);
  end

  a_runs_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && run_ready |-> run[32+:16] >= last_out && run[32+:16] <= next_item &&
      (!second_used || (run[82+:16] >= run[32+:16] && run[82+:16] <= next_item)));

endmodule

bind hsl_tbk_merge hsl_tbk_merge_chk #(
    .WALKERS(WALKERS)
) u_hsl_tbk_merge_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .discard  (discard),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_runs  (in_runs),
    .in_item  (in_item),
    .run_valid(run_valid),
    .run_ready(run_ready),
    .run      (run)
);

// Bound assertions for the walked-run store and the merger's input.
module hsl_tbk_store_chk #(
    parameter int ROWS           = 16,
    parameter int WALKERS        = 4,
    parameter int PROGRESS_BOUND = 4096
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  release_q,
    input logic                  align_open_q,
    input logic [      ROWS-1:0] pea_tbk_end_valid,
    input logic [      ROWS-1:0] tbk_pea_end_ready,
    input logic [   78*ROWS-1:0] pea_tbk_end,
    input logic                  flt_tbk_run_ready,
    input logic                  flt_tbk_pen_ready,
    input logic [          15:0] next_id,
    input logic [   WALKERS-1:0] walk_valid,
    input logic [   WALKERS-1:0] store_ready,
    input logic [   WALKERS-1:0] merge_ready,
    input logic [WALKERS*49-1:0] walk_runs,
    input logic [WALKERS*16-1:0] walk_item,
    input logic                  store_valid,
    input logic                  store_take,
    input logic [          48:0] store_runs,
    input logic                  holds_next
);

  // SCOREBOARD
  // Entries written to the store must come back to the merger in the order
  // written, with the same data, once each, and before any entry of the same
  // item that the merger takes from its walker.
  logic [48:0] stored           [int] [$];
  bit          walked_end       [int];
  bit          taken_direct     [int];
  bit          ended            [int];
  int          entries_held = 0;
  int          entries_peak = 0;
  int          direct_items = 0;
  int          stored_items = 0;
  int          wait_q = 0;
  logic [15:0] wait_id = '0;

  always @(posedge clk) begin
    if (!rst_n || clear || release_q) begin
      if (rst_n && clear && !release_q && stored.num() != 0) begin
        $error("hsl_tbk_store_chk: %0d items left in the store at the end of the tile",
               stored.num());
      end
      stored.delete();
      walked_end.delete();
      taken_direct.delete();
      ended.delete();
      entries_held <= 0;
      wait_q       <= 0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        if (pea_tbk_end_valid[r]) ended[int'(pea_tbk_end[r*78+:16])] = 1'b1;
      end

      for (int w = 0; w < WALKERS; w++) begin
        automatic int          id = int'(walk_item[w*16+:16]);
        automatic logic [48:0] entry = walk_runs[w*49+:49];
        if (walk_valid[w] && store_ready[w]) begin
          a_store_not_next :
          assert (id != int'(next_id))
          else $error("hsl_tbk_store_chk: item %0d written while the merger expects it", id);
          a_store_not_merged :
          assert (id > int'(next_id))
          else $error("hsl_tbk_store_chk: item %0d written after the merger passed it", id);
          a_store_once :
          assert (!walked_end.exists(id) && !taken_direct.exists(id))
          else $error("hsl_tbk_store_chk: item %0d written twice", id);
          if (!stored.exists(id)) stored_items++;
          stored[id].push_back(entry);
          entries_held++;
          if (entry[48]) walked_end[id] = 1'b1;
        end
        if (walk_valid[w] && merge_ready[w]) begin
          a_direct_after_store :
          assert (!stored.exists(id) || stored[id].size() == 0)
          else
            $error(
                "hsl_tbk_store_chk: item %0d taken from its walker with %0d entries stored",
                id,
                stored[id].size()
            );
          if (!taken_direct.exists(id)) direct_items++;
          taken_direct[id] = 1'b1;
          if (entry[48] && stored.exists(id)) stored.delete(id);
        end
      end

      if (store_valid && store_take) begin
        automatic int id = int'(next_id);
        a_store_out_known :
        assert (stored.exists(id) && stored[id].size() != 0)
        else $error("hsl_tbk_store_chk: item %0d leaves the store but was not written", id);
        if (stored.exists(id) && stored[id].size() != 0) begin
          a_store_out_data :
          assert (stored[id][0] == store_runs)
          else
            $error(
                "hsl_tbk_store_chk: item %0d entry %h leaves, %h was written",
                id,
                store_runs,
                stored[id][0]
            );
          void'(stored[id].pop_front());
          entries_held--;
          if (store_runs[48]) begin
            a_store_item_whole :
            assert (stored[id].size() == 0)
            else $error("hsl_tbk_store_chk: item %0d ends with entries still stored", id);
            stored.delete(id);
          end
        end
      end

      if (entries_held > entries_peak) entries_peak = entries_held;

      // PROGRESS
      // Cycles in which the merger's item has ended and the filter takes
      // every transfer, counted until the merger moves on.
      if (next_id != wait_id) begin
        wait_q <= 0;
      end else if (align_open_q && ended.exists(
              int'(next_id)
          ) && flt_tbk_run_ready && flt_tbk_pen_ready) begin
        wait_q <= wait_q + 1;
      end
    end
    wait_id <= next_id;
  end

  // The store holds the merger's item only while it is stored, queued or read.
  a_holds_next_served :
  assert property (@(posedge clk) disable iff (!rst_n || release_q || clear)
      holds_next |-> ##[0:3] (store_valid || !holds_next || release_q || clear));

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_valid && store_take && merge_ready != '0));

  a_store_write_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store_ready));

  a_merge_progress :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < PROGRESS_BOUND);

  final begin
    $display(
        "hsl_tbk: walked-run store held at most %0d entries, %0d items stored and %0d taken from a walker",
        entries_peak, stored_items, direct_items);
  end

endmodule

// Bound assertions on the walked-run store's own state, in builds that have one.
module hsl_tbk_store_state_chk #(
    parameter int ITEMS = 64,
    parameter int PAGES = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             discard,
    input logic [     15:0] next_id,
    input logic [ITEMS-1:0] dir_valid,
    input logic [PAGES-1:0] free_pages,
    input logic             spare_valid,
    input logic [     15:0] rd_item
);

  int items_peak = 0;
  int pages_peak = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if ($countones(dir_valid) > items_peak) items_peak = $countones(dir_valid);
      if (PAGES - $countones(free_pages) - int'(spare_valid) > pages_peak)
        pages_peak = PAGES - $countones(free_pages) - int'(spare_valid);
    end
  end

  // The reader never falls behind the merger, so a stored part of the
  // merger's item is always found before its walker is taken.
  a_reader_not_behind :
  assert property (@(posedge clk) disable iff (!rst_n) discard || rd_item >= next_id);

  c_store_items_full :
  cover property (@(posedge clk) disable iff (!rst_n) dir_valid == '1);

  c_store_pages_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_pages == '0 && !spare_valid);

  final begin
    $display("hsl_tbk: walked-run store held at most %0d items and %0d pages", items_peak,
             pages_peak);
  end

endmodule

bind hsl_tbk hsl_tbk_store_chk #(
    .ROWS   (ROWS),
    .WALKERS(WALKERS)
) u_hsl_tbk_store_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear            (merge_clear),
    .release_q        (release_q),
    .align_open_q     (align_open_q),
    .pea_tbk_end_valid(pea_tbk_end_valid),
    .tbk_pea_end_ready(tbk_pea_end_ready),
    .pea_tbk_end      (pea_tbk_end),
    .flt_tbk_run_ready(flt_tbk_run_ready),
    .flt_tbk_pen_ready(flt_tbk_pen_ready),
    .next_id          (merge_next_id),
    .walk_valid       (walk_out_valid),
    .store_ready      (store_walk_ready),
    .merge_ready      (merge_walk_ready),
    .walk_runs        (walk_out_run),
    .walk_item        (walk_out_item),
    .store_valid      (store_out_valid),
    .store_take       (store_out_ready),
    .store_runs       (store_out_run),
    .holds_next       (store_holds_next)
);

bind hsl_tbk_store hsl_tbk_store_state_chk #(
    .ITEMS(ITEMS),
    .PAGES(PAGES)
) u_hsl_tbk_store_state_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .discard    (discard),
    .next_id    (next_id),
    .dir_valid  (dir_valid_q),
    .free_pages (free_q),
    .spare_valid(spare_valid_q),
    .rd_item    (rd_item_q)
);

// Bound assertions for the row scheduler.
module hsl_seq_sched_chk #(
    parameter int ROWS = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic         in_ready,
    input logic         in_fixed,
    input logic [  4:0] in_rank,
    input logic [  4:0] in_block,
    input logic [  3:0] in_first,
    input logic [  4:0] wave_now,
    input logic [ROWS-1:0] fixed_valid,
    input logic [ROWS-1:0] fixed_place,
    input logic         open_valid,
    input logic         open_place,
    input logic [  3:0] open_pick,
    input logic [ROWS-1:0] open_rows,
    input logic [ROWS-1:0] idle_rows,
    input logic [ROWS-1:0] seq_pea_item_valid,
    input logic [ROWS-1:0] pea_seq_item_ready,
    input logic [ 159:0] seq_pea_item
);

  // BUBBLE PATHS
  // The row counter assumes that the paths of one bubble arrive in rank order.
  logic [4:0] last_rank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_rank_q <= 5'd0;
    else if (in_valid && in_ready && in_fixed) last_rank_q <= in_rank;
  end

  a_rank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_fixed && in_rank != 5'd0 |-> in_rank == last_rank_q + 5'd1);

  a_block_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_fixed |-> in_block <= ROWS);

  a_wave_matches_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_fixed |-> wave_now == in_rank % in_block);

  // PLACEMENT
  a_fixed_open :
  assert property (@(posedge clk) disable iff (!rst_n) (fixed_place & ~open_rows) == '0);

  // A row with a queued path is left to that path.
  a_two_rows :
  assert property (@(posedge clk) disable iff (!rst_n) open_place |-> !fixed_valid[open_pick]);

  a_open_row :
  assert property (@(posedge clk) disable iff (!rst_n) open_place |-> open_rows[open_pick]);

  // A sequential item never waits while a row is idle with no path queued.
  a_idle_row_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && ((idle_rows & ~fixed_valid) != '0) |-> open_place && idle_rows[open_pick]);


  // HAND-OVER
  for (genvar r = 0; r < ROWS; r++) begin : g_offer
    a_offer_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_pea_item_valid[r] && !pea_seq_item_ready[r] |=>
        seq_pea_item_valid[r] && $stable(seq_pea_item));
  end

  a_one_offer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_pea_item_valid));

  c_open_past_fixed :
  cover property (@(posedge clk) disable iff (!rst_n)
      (fixed_valid & ~fixed_place) != '0 && open_place);

  c_two_paths_placed :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(fixed_place) > 1);

endmodule

bind hsl_seq_sched hsl_seq_sched_chk #(
    .ROWS(ROWS)
) u_hsl_seq_sched_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid          (in_valid),
    .in_ready          (in_ready),
    .in_fixed          (in_fixed),
    .in_rank           (in_rank),
    .in_block          (in_block),
    .in_first          (in_first),
    .wave_now          (wave_now),
    .fixed_valid       (fixed_valid),
    .fixed_place       (fixed_place),
    .open_valid        (open_valid),
    .open_place        (open_place),
    .open_pick         (4'(open_pick)),
    .open_rows         (open_rows),
    .idle_rows         (idle_rows),
    .seq_pea_item_valid(seq_pea_item_valid),
    .pea_seq_item_ready(pea_seq_item_ready),
    .seq_pea_item      (seq_pea_item)
);

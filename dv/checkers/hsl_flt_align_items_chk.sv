// Bound assertions for the alignment item walk.
module hsl_flt_align_items_chk #(
    parameter int BUF = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        release_tile,
    input logic        p1_valid_q,
    input logic        p2_valid_q,
    input logic        p3_valid_q,
    input logic        p4_valid_q,
    input logic        p4_empty,
    input logic        item_push,
    input logic        out_ready,
    input logic [ 3:0] out_count,
    input logic        head_pop,
    input logic        head_valid,
    input logic        enter_bridge,
    input logic        enter_anchor,
    input logic        chains_busy,
    input logic        done,
    input logic        item_valid,
    input logic        item_ready,
    input logic [15:0] item_id
);

  // ITEM PIPELINE
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) item_push |-> out_ready);

  // The buffer and the pipeline together hold at most BUF items.
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      5'(out_count) + 5'(p1_valid_q) + 5'(p2_valid_q) + 5'(p3_valid_q) + 5'(p4_valid_q) <=
      5'(BUF));

  a_release_stops :
  assert property (@(posedge clk) disable iff (!rst_n) release_tile |=> !p1_valid_q);

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  // ALIGN is answered only once no read of the walk is in flight.
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !chains_busy);

  // Items leave in ID order from 0.
  logic [15:0] next_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_id_q <= 16'd0;
    else if (start) next_id_q <= 16'd0;
    else if (item_valid && item_ready) next_id_q <= next_id_q + 16'd1;
  end

  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> item_id == next_id_q);

  c_items_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) item_push && $past(item_push));

  c_bridge_then_anchor :
  cover property (@(posedge clk) disable iff (!rst_n) enter_anchor && $past(enter_bridge));

  c_empty_bridge :
  cover property (@(posedge clk) disable iff (!rst_n) p4_valid_q && p4_empty);

  c_release_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) release_tile && chains_busy);

endmodule

bind hsl_flt_align_items hsl_flt_align_items_chk #(
    .BUF(HSL_FLT_ALIGN_BUF)
) u_hsl_flt_align_items_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .release_tile(release_tile),
    .p1_valid_q  (p1_valid_q),
    .p2_valid_q  (p2_valid_q),
    .p3_valid_q  (p3_valid_q),
    .p4_valid_q  (p4_valid_q),
    .p4_empty    (p4_empty),
    .item_push   (item_push),
    .out_ready   (out_ready),
    .out_count   (out_count),
    .head_pop    (head_pop),
    .head_valid  (head_valid),
    .enter_bridge(enter_bridge),
    .enter_anchor(enter_anchor),
    .chains_busy (chains_busy),
    .done        (done),
    .item_valid  (item_valid),
    .item_ready  (item_ready),
    .item_id     (item[15:0])
);

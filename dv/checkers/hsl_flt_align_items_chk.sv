// Bound assertions for the alignment item walk.
module hsl_flt_align_items_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 6:0] stack_count_q,
    input logic        stack_push,
    input logic        stack_pop,
    input logic        back_fold,
    input logic        s1_valid_q,
    input logic        s2_valid_q,
    input logic        out_ready,
    input logic [ 2:0] out_count,
    input logic        release_tile,
    input logic        item_valid,
    input logic        item_ready,
    input logic [15:0] item_id,
    input logic        start,
    input logic        glb_req,
    input logic        glb_we,
    input logic [15:0] glb_addr,
    input logic        glb_gnt
);

  // STACK
  a_stack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stack_count_q <= 7'd64);

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) stack_pop |-> stack_count_q != 7'd0);

  a_push_or_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(stack_push && stack_pop));

  // ITEM PIPELINE
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q |-> out_ready);

  // The buffer and the pipeline together hold at most four items.
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      4'(out_count) + 4'(s1_valid_q) + 4'(s2_valid_q) <= 4'd4);

  a_release_stops :
  assert property (@(posedge clk) disable iff (!rst_n) release_tile |=> !s1_valid_q);

  // Items leave in ID order from 0.
  logic [15:0] next_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_id_q <= 16'd0;
    else if (start) next_id_q <= 16'd0;
    else if (item_valid && item_ready) next_id_q <= next_id_q + 16'd1;
  end

  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> item_id == next_id_q);

  // BUFFER PORT
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      glb_req && !glb_gnt |=> glb_req && $stable(glb_addr) && $stable(glb_we));

  c_long_chain :
  cover property (@(posedge clk) disable iff (!rst_n) back_fold);

  c_stack_full :
  cover property (@(posedge clk) disable iff (!rst_n) stack_count_q == 7'd64);

  c_link_reused :
  cover property (@(posedge clk) disable iff (!rst_n) stack_push && $past(stack_push));

  c_items_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid_q && $past(s2_valid_q));

endmodule

bind hsl_flt_align_items hsl_flt_align_items_chk u_hsl_flt_align_items_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .stack_count_q(stack_count_q),
    .stack_push   (stack_push),
    .stack_pop    (stack_pop),
    .back_fold    (back_fold),
    .s1_valid_q   (s1_valid_q),
    .s2_valid_q   (s2_valid_q),
    .out_ready    (out_ready),
    .out_count    (out_count),
    .release_tile (release_tile),
    .item_valid   (item_valid),
    .item_ready   (item_ready),
    .item_id      (item[15:0]),
    .start        (start),
    .glb_req      (glb_req),
    .glb_we       (glb_we),
    .glb_addr     (glb_addr),
    .glb_gnt      (glb_gnt)
);

// Bound assertions for the scratchpad rings and bank schedule.
module hsl_spad_ring_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] head_q,
    input logic [7:0] tail_q,
    input logic [7:0] item_words_q,
    input logic [8:0] free_q,
    input logic [8:0] item_room_q,
    input logic       alloc_valid,
    input logic       alloc_first,
    input logic       alloc_ready,
    input logic       alloc_overflow,
    input logic       alloc_take,
    input logic [7:0] alloc_words,
    input logic       free_valid,
    input logic [7:0] free_words
);

  // RING
  // Live words are [tail, head), so an allocation never reaches a live word.
  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 8'(head_q - tail_q) <= 8'd128);

  a_alloc_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take |-> 9'(8'(head_q - tail_q)) + 9'(alloc_words) <= 9'd128);

  a_free_live_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> 9'(free_words) <= 9'(8'(head_q - tail_q)));

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_q == 9'd128 - 9'(8'(head_q - tail_q)));

  a_item_room :
  assert property (@(posedge clk) disable iff (!rst_n) item_room_q == 9'd128 - 9'(item_words_q));

  a_item_bound :
  assert property (@(posedge clk) disable iff (!rst_n) item_words_q <= 8'd128);

  a_overflow_only_when_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_overflow |->
      (alloc_first ? 9'd0 : 9'(item_words_q)) + 9'(alloc_words) > 9'd128);

  a_ready_implies_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ready && !alloc_overflow |-> alloc_take);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) 8'(head_q - tail_q) == 8'd128);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_overflow);

endmodule

bind hsl_spad_ring hsl_spad_ring_chk u_hsl_spad_ring_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .head_q        (head_q),
    .tail_q        (tail_q),
    .item_words_q  (item_words_q),
    .free_q        (free_q),
    .item_room_q   (item_room_q),
    .alloc_valid   (alloc_valid),
    .alloc_first   (alloc_first),
    .alloc_ready   (alloc_ready),
    .alloc_overflow(alloc_overflow),
    .alloc_take    (alloc_take),
    .alloc_words   (alloc_words),
    .free_valid    (free_valid),
    .free_words    (free_words)
);

module hsl_spad_chk #(
    parameter int ROWS    = 16,
    parameter int WALKERS = 4,
    parameter int TBK_LAT = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [       ROWS-1:0] pea_spad_req,
    input logic [       ROWS-1:0] spad_pea_gnt,
    input logic [       ROWS-1:0] spad_pea_rvalid,
    input logic [       ROWS-1:0] pea_spad_we,
    input logic [    WALKERS-1:0] tbk_spad_req,
    input logic [  4*WALKERS-1:0] tbk_spad_row,
    input logic [    WALKERS-1:0] spad_tbk_rvalid,
    input logic [    WALKERS-1:0] tbk_spad_free_valid,
    input logic [  4*WALKERS-1:0] tbk_spad_free_row
);

  // TRACEBACK PORTS
  // Any walker reaches any row, but never two walkers one row in a cycle.
  function automatic bit tbk_on_row(logic [WALKERS-1:0] req, logic [4*WALKERS-1:0] row_ids,
                                    int row);
    for (int w = 0; w < WALKERS; w++) begin
      if (req[w] && row_ids[w*4+:4] == row) return 1'b1;
    end
    return 1'b0;
  endfunction

  for (genvar w = 0; w < WALKERS; w++) begin : g_walker
    a_tbk_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        tbk_spad_req[w] |-> ##TBK_LAT spad_tbk_rvalid[w]);

    a_tbk_no_extra :
    assert property (@(posedge clk) disable iff (!rst_n)
        spad_tbk_rvalid[w] |-> $past(tbk_spad_req[w], TBK_LAT));

    a_tbk_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        tbk_spad_req[w] |-> tbk_spad_row[w*4+:4] < ROWS);

    a_free_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        tbk_spad_free_valid[w] |-> tbk_spad_free_row[w*4+:4] < ROWS);

    for (genvar other = w + 1; other < WALKERS; other++) begin : g_other
      a_walkers_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          tbk_spad_req[w] && tbk_spad_req[other] |->
          tbk_spad_row[w*4+:4] != tbk_spad_row[other*4+:4]);

      a_frees_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          tbk_spad_free_valid[w] && tbk_spad_free_valid[other] |->
          tbk_spad_free_row[w*4+:4] != tbk_spad_free_row[other*4+:4]);
    end
  end

  // ROW SCHEDULE
  // A traceback read takes its row's banks in the cycle after its request.
  logic [  WALKERS-1:0] tbk_req_q;
  logic [4*WALKERS-1:0] tbk_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbk_req_q <= '0;
      tbk_row_q <= '0;
    end else begin
      tbk_req_q <= tbk_spad_req;
      tbk_row_q <= tbk_spad_row;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    a_traceback_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        tbk_on_row(tbk_req_q, tbk_row_q, row) |-> !spad_pea_gnt[row]);

    a_row_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        pea_spad_req[row] && !tbk_on_row(tbk_req_q, tbk_row_q, row) |-> spad_pea_gnt[row]);

    a_gnt_needs_req :
    assert property (@(posedge clk) disable iff (!rst_n) spad_pea_gnt[row] |-> pea_spad_req[row]);

    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        spad_pea_gnt[row] && !pea_spad_we[row] |=> spad_pea_rvalid[row]);

    c_held :
    cover property (@(posedge clk) disable iff (!rst_n) pea_spad_req[row] && !spad_pea_gnt[row]);
  end

endmodule

bind hsl_spad hsl_spad_chk #(
    .ROWS   (ROWS),
    .WALKERS(WALKERS),
    .TBK_LAT(HSL_SPAD_TBK_LAT)
) u_hsl_spad_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .pea_spad_req       (pea_spad_req),
    .spad_pea_gnt       (spad_pea_gnt),
    .spad_pea_rvalid    (spad_pea_rvalid),
    .pea_spad_we        (pea_spad_we),
    .tbk_spad_req       (tbk_spad_req),
    .tbk_spad_row       (tbk_spad_row),
    .spad_tbk_rvalid    (spad_tbk_rvalid),
    .tbk_spad_free_valid(tbk_spad_free_valid),
    .tbk_spad_free_row  (tbk_spad_free_row)
);

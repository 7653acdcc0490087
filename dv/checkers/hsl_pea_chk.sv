// Bound assertions for a PE row.
module hsl_pea_row_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         item_valid,
    input logic         item_ready,
    input logic         allow_item,
    input logic         busy,
    input logic         spad_req,
    input logic         spad_we,
    input logic [   4:0] spad_en,
    input logic [  34:0] spad_addr,
    input logic [1279:0] spad_wdata,
    input logic         spad_gnt,
    input logic         spad_rvalid,
    input logic         alloc_valid,
    input logic         alloc_first,
    input logic [  7:0] alloc_words,
    input logic         alloc_ready,
    input logic         ed_valid,
    input logic         ed_ready,
    input logic [ 49:0] ed,
    input logic         end_valid,
    input logic         end_ready,
    input logic [ 77:0] end_data,
    input logic         pass_finish,
    input logic         wpend,
    input logic         prologue,
    input logic         land_read_any,
    input logic         land_other,
    input logic         src_load,
    input logic         src_full,
    input logic         compute,
    input logic         ext_busy,
    input logic         item_stop,
    input logic         look,
    input logic         load_more,
    input logic [  2:0] slot,
    input logic [  6:0] land,
    input logic         first_load,
    input logic         own,
    input logic         pe_extend,
    input logic [ 11:0] pe_fix,
    input logic [191:0] pe_fix_offset,
    input logic [191:0] pe_lane_m,
    input logic [1127:0] pe_wbuf
);

  localparam logic [2:0] SLOT_OPEN1 = 3'd1;
  localparam logic [2:0] SLOT_OPEN2 = 3'd2;
  localparam logic [2:0] SLOT_MIS = 3'd3;
  localparam logic [2:0] SLOT_WRITE = 3'd4;

  logic stolen;
  assign stolen = spad_req && !spad_gnt;

  // SCRATCHPAD PORT
  a_spad_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_req && !spad_gnt |=> spad_req && $stable({spad_we, spad_en, spad_addr}));

  a_spad_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_req && spad_we && !spad_gnt |=> $stable(spad_wdata));

  a_spad_banks :
  assert property (@(posedge clk) disable iff (!rst_n) spad_req |-> spad_en != 5'd0);

  a_spad_write_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_req && spad_we && spad_en != 5'b00010 |-> spad_en == 5'b11111 || spad_en == 5'b00111);

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_req && spad_gnt && !spad_we |=> spad_rvalid);

  a_read_lands :
  assert property (@(posedge clk) disable iff (!rst_n) spad_rvalid == land_read_any);

  // ALLOCATION
  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready |=> alloc_valid && $stable({alloc_first, alloc_words}));

  a_alloc_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_words != 8'd0);

  // RESULTS
  a_ed_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ed_valid && !ed_ready |=> ed_valid && $stable(ed));

  a_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_ready |=> end_valid && $stable(end_data));

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(ed_valid && end_valid));

  // ITEM
  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) item_ready == (!busy && allow_item));

  a_results_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (ed_valid || end_valid) |-> busy);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({item_ready, busy, spad_req, alloc_valid, ed_valid, end_valid}));

  // COVERAGE
  c_spad_stall :
  cover property (@(posedge clk) disable iff (!rst_n) spad_req && !spad_gnt);

  // PASS ROUNDS
  a_wbuf_free :
  assert property (@(posedge clk) disable iff (!rst_n) pass_finish |-> !wpend);

  // A pass write takes the pass in the write bank, the trailer excepted.
  a_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_req && spad_we && spad_en != 5'b00010 |-> wpend);

  // A prologue read, the directory lookup and the end of an item find no
  // pass in the source, lane or write bank.
  a_prologue_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_req && !spad_we && prologue |-> !wpend && !ext_busy && !src_full);

  a_look_empty :
  assert property (@(posedge clk) disable iff (!rst_n) look |-> !wpend && !ext_busy && !src_full);

  a_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ed_valid || end_valid |-> !wpend && !ext_busy && !src_full);

  // A pass in the write bank is written by the third cycle after its move,
  // plus one for each cycle from the move on that a traceback read takes
  // from the row. The count holds the cycles since the move that were not taken.
  logic [3:0] write_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_wait <= '0;
    else if (pass_finish) write_wait <= stolen ? 4'd0 : 4'd1;
    else if (wpend && !stolen && write_wait != 4'hf) write_wait <= write_wait + 1'b1;
  end

  a_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wpend |-> write_wait <= 4'd3);

  // The lane bank takes a compute only when its pass moves out in the same
  // cycle, and the runs landing in that cycle belong to the moving pass.
  a_lane_free :
  assert property (@(posedge clk) disable iff (!rst_n) compute |-> !ext_busy || pass_finish);

  a_runs_move :
  assert property (@(posedge clk) disable iff (!rst_n) compute && |pe_fix |-> pass_finish);

  for (genvar pe = 0; pe < 12; pe++) begin : g_move
    a_move_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_finish |=> pe_wbuf[pe*94+:16] ==
        $past(pe_fix[pe] ? pe_fix_offset[pe*16+:16] : pe_lane_m[pe*16+:16]));
  end

  // The first read of a round follows the source bank load, unless a write goes first.
  a_round_follows_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_load && load_more && !item_stop |=>
      slot == SLOT_OPEN1 || slot == SLOT_OPEN2 || slot == SLOT_MIS || slot == SLOT_WRITE);

  // Every window shifts once per pass, and three times before the first pass of a score.
  for (genvar access = 0; access < 7; access++) begin : g_window
    logic [1:0] shifts;
    logic [2:0] total;

    assign total = shifts + land[access];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) shifts <= '0;
      else if ($rose(prologue) || src_load) shifts <= '0;
      else if (land[access] && shifts != 2'd3) shifts <= shifts + 1'b1;
    end

    a_window_shifts :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_load |-> total == (first_load ? 3'd3 : 3'd1));
  end

  c_load_landing :
  cover property (@(posedge clk) disable iff (!rst_n) src_load && land[0]);

  c_load_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) src_load && !land[0]);

  // The row writes no PE bank that it does not own.
  a_extend_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_extend || compute || src_load || pass_finish |-> own);

  a_source_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) src_load |-> !src_full);

  a_compute_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) compute |-> src_full);

  // Only the M word at s-x may bring read data in the cycle the source bank is loaded.
  a_load_settled :
  assert property (@(posedge clk) disable iff (!rst_n) src_load |-> !land_other);

  c_read_stolen :
  cover property (@(posedge clk) disable iff (!rst_n) spad_req && !spad_we && !spad_gnt);

  c_write_stolen :
  cover property (@(posedge clk) disable iff (!rst_n) spad_req && spad_we && !spad_gnt && !prologue);

  c_overlapped_write :
  cover property (@(posedge clk) disable iff (!rst_n) wpend && spad_gnt && busy);

  c_alloc_stall :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc_ready);

  c_overflow_end :
  cover property (@(posedge clk) disable iff (!rst_n) end_valid && end_data[36]);

endmodule

bind hsl_pea_row hsl_pea_row_chk u_hsl_pea_row_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .item_valid  (item_valid),
    .item_ready  (item_ready),
    .allow_item  (allow_item),
    .busy        (busy),
    .spad_req    (spad_req),
    .spad_we     (spad_we),
    .spad_en     (spad_en),
    .spad_addr   (spad_addr),
    .spad_wdata  (spad_wdata),
    .spad_gnt    (spad_gnt),
    .spad_rvalid (spad_rvalid),
    .alloc_valid (alloc_valid),
    .alloc_first (alloc_first),
    .alloc_words (alloc_words),
    .alloc_ready (alloc_ready),
    .ed_valid    (ed_valid),
    .ed_ready    (ed_ready),
    .ed          (ed),
    .end_valid   (end_valid),
    .end_ready   (end_ready),
    .end_data    (end_data),
    .pass_finish  (finish),
    .wpend        (wpend_q),
    .prologue     (prologue),
    .land_read_any(|land_read),
    .land_other   (|land_read[HSL_ROW_ACCESSES-1:1]),
    .src_load     (src_load),
    .src_full     (src_full_q),
    .compute      (compute),
    .ext_busy     (ext_busy_q),
    .item_stop    (item_stop),
    .look         (state_q == HSL_ROW_ST_LOOK),
    .load_more    (fetch_pass + 1'b1 != cur_words_q),
    .slot         (fetch_slot),
    .land         (land),
    .first_load   (fetch_pass == '0),
    .own          (pe_own_q),
    .pe_extend    (pe_extend),
    .pe_fix       (pe_fix),
    .pe_fix_offset(pe_fix_offset),
    .pe_lane_m    (pe_lane_m),
    .pe_wbuf      (pe_wbuf)
);

// Bank ownership of one PE.
module hsl_pea_pe_chk #(
    parameter int COPIES = 15
) (
    input logic              clk,
    input logic              rst_n,
    input logic [COPIES-1:0] own_chain,
    input logic              chain_sel,
    input logic              chain_busy,
    input logic              row_write
);

  // Every operator and bank of the PE sees the same owner.
  a_owner_copies :
  assert property (@(posedge clk) disable iff (!rst_n) own_chain == '0 || own_chain == '1);

  // A row writes no bank of a PE that still holds a chaining operation.
  a_row_write_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_sel && row_write |-> !chain_busy);

  c_row_write :
  cover property (@(posedge clk) disable iff (!rst_n) !chain_sel && row_write);

endmodule

bind hsl_pea_pe hsl_pea_pe_chk #(
    .COPIES(HSL_PE_OWN_COPIES)
) u_hsl_pea_pe_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .own_chain (own_chain),
    .chain_sel (chain_sel),
    .chain_busy(chain_busy),
    .row_write (src_load || compute || extend || finish)
);

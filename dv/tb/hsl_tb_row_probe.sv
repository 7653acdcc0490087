// Rows that take each alignment and edit-distance item, and the cycles of its take and end.

package hsl_tb_row_pkg;
  class hsl_tb_row_item;
    int row;
    longint taken;
    longint ended = -1;
    bit edit;
    int id;
    longint q_start;
    int q_len;
    int pair;
    int rank;
    int first_row;
    int rows;
  endclass

  longint cycle;  // rising edges since time 0
  hsl_tb_row_item items[$];  // in the order of their takes
  int unmatched_ends;  // ends that no open item of the row or result fields matches
  longint mode_cycles[4];  // cycles per array mode since time 0
  longint mode_busy[4];  // busy row-cycles per array mode since time 0
  longint ring_wait;  // row-cycles with an allocation of ring words waiting
  longint edit_ends[16];  // result merge handshakes per row, moved after the edge
  int current_mode;  // array mode of the last cycle, moved after the edge

  // Ends the open item of a row that was taken before the cycle of its end.
  function automatic void end_item(int row, bit edit, longint end_cycle);
    for (int n = items.size() - 1; n >= 0; n--) begin
      if (items[n].row != row || items[n].taken >= end_cycle) continue;
      if (items[n].ended < 0 && items[n].edit == edit) items[n].ended = end_cycle;
      else unmatched_ends++;
      return;
    end
    unmatched_ends++;
  endfunction
endpackage

// An alignment item ends with its handshake on the row's end stream and an edit-distance
// item with the handshake of its result into the array's result merge.
module hsl_tb_row_probe #(
    parameter int ROWS = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [       ROWS-1:0] seq_pea_item_valid,
    input logic [       ROWS-1:0] pea_seq_item_ready,
    input logic [          143:0] seq_pea_item,
    input logic [       ROWS-1:0] pea_tbk_end_valid,
    input logic [       ROWS-1:0] tbk_pea_end_ready,
    input logic [       ROWS-1:0] pea_spad_alloc_valid,
    input logic [       ROWS-1:0] spad_pea_alloc_ready,
    input logic [            1:0] pea_prf_mode
);
  `include "hsl_if.vh"

  longint edit_ends_seen[ROWS];

  // Busy rows follow the handshake tallies of hsl_tb_prf_row_probe, read before they move.
  always @(posedge clk) begin
    hsl_tb_row_pkg::cycle++;
    if (rst_n) begin
      automatic int busy = 0;
      for (int r = 0; r < ROWS; r++)
      if (hsl_tb_prf_pkg::items_taken[r] > hsl_tb_prf_pkg::align_ends[r]
          + hsl_tb_prf_pkg::edit_ends[r])
        busy++;
      hsl_tb_row_pkg::mode_cycles[pea_prf_mode]++;
      hsl_tb_row_pkg::current_mode <= int'(pea_prf_mode);
      hsl_tb_row_pkg::mode_busy[pea_prf_mode] += busy;
      hsl_tb_row_pkg::ring_wait += $countones(pea_spad_alloc_valid & ~spad_pea_alloc_ready);

      // ends first, so that a row's next take in the same cycle stays open
      for (int r = 0; r < ROWS; r++) begin
        while (edit_ends_seen[r] < hsl_tb_row_pkg::edit_ends[r]) begin
          hsl_tb_row_pkg::end_item(r, 1, hsl_tb_row_pkg::cycle - 1);
          edit_ends_seen[r]++;
        end
        if (pea_tbk_end_valid[r] && tbk_pea_end_ready[r])
          hsl_tb_row_pkg::end_item(r, 0, hsl_tb_row_pkg::cycle);
      end

      // takes
      for (int r = 0; r < ROWS; r++) begin
        if (seq_pea_item_valid[r] && pea_seq_item_ready[r]) begin
          automatic hsl_tb_row_pkg::hsl_tb_row_item item = new();
          item.row = r;
          item.taken = hsl_tb_row_pkg::cycle;
          item.edit = seq_pea_item[HSL_ITEM_EDIT_BIT];
          item.id = int'(seq_pea_item[HSL_ITEM_ID_LSB+:HSL_ITEM_ID_W]);
          item.q_start = longint'(seq_pea_item[HSL_ITEM_Q_START_LSB+:32]);
          item.q_len = int'(seq_pea_item[HSL_ITEM_Q_LEN_LSB+:HSL_ITEM_LEN_W]);
          item.pair = int'(seq_pea_item[HSL_ITEM_PAIR_LSB+:12]);
          item.rank = int'(seq_pea_item[HSL_ITEM_RANK_LSB+:5]);
          item.first_row = int'(seq_pea_item[HSL_ITEM_FIRST_ROW_LSB+:4]);
          item.rows = int'(seq_pea_item[HSL_ITEM_ROWS_LSB+:5]);
          hsl_tb_row_pkg::items.push_back(item);
        end
      end
    end
  end
endmodule

// The handshake tallies move after the edge, so the row probe sees an end one cycle later
// whatever the order of the two probes.
module hsl_tb_row_merge_probe #(
    parameter int N = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] in_valid,
    input logic [N-1:0] in_ready
);
  always @(posedge clk)
    if (rst_n)
      for (int r = 0; r < N; r++)
      if (in_valid[r] && in_ready[r])
        hsl_tb_row_pkg::edit_ends[r] <= hsl_tb_row_pkg::edit_ends[r] + 1;
endmodule

bind hsl_pea hsl_tb_row_probe #(
    .ROWS(ROWS)
) u_hsl_tb_row_probe (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_pea_item_valid(seq_pea_item_valid),
    .pea_seq_item_ready(pea_seq_item_ready),
    .seq_pea_item      (seq_pea_item),
    .pea_tbk_end_valid (pea_tbk_end_valid),
    .tbk_pea_end_ready (tbk_pea_end_ready),
    .pea_spad_alloc_valid(pea_spad_alloc_valid),
    .spad_pea_alloc_ready(spad_pea_alloc_ready),
    .pea_prf_mode      (pea_prf_mode)
);

bind hsl_pea_merge hsl_tb_row_merge_probe #(
    .N(N)
) u_hsl_tb_row_merge_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready)
);

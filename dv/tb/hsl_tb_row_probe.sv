// Rows that take each alignment and edit-distance item, and the cycles of its take and end.

package hsl_tb_row_pkg;
  class hsl_tb_row_item;
    int row;
    longint taken;
    longint ended = -1;
    longint offered = -1;  // first cycle of an alignment end on offer
    bit edit;
    int id;
    longint q_start;
    int q_len;
    int p_len;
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

  // alignment supply, from hsl_tb_row_align_probe
  longint align_idle_empty;  // idle row-cycles in alignment mode with no item in the scheduler
  longint align_idle_held;  // idle row-cycles in alignment mode with an item in the scheduler
  longint align_intake[$];  // cycle of every alignment item taken from the filter
  int align_intake_id[$];  // its item ID
  longint align_mode_end[$];  // last cycle of every run of alignment mode
  longint edit_intake[$];  // cycle of every edit-distance item taken from the filter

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

  // Marks the first cycle in which the open alignment item of a row offers its end.
  function automatic void offer_end(int row, longint offer_cycle);
    for (int n = items.size() - 1; n >= 0; n--) begin
      if (items[n].row != row || items[n].edit || items[n].taken >= offer_cycle) continue;
      if (items[n].ended < 0 && items[n].offered < 0) items[n].offered = offer_cycle;
      return;
    end
  endfunction

  function automatic longint item_compute(hsl_tb_row_item item);
    return ((item.offered >= 0) ? item.offered : item.ended) - item.taken;
  endfunction

  // Alignment items of each tile against the rows: a tile starts at item 0. The intake span
  // runs from the first to the last item taken from the filter, and the drain from there to
  // the end of the tile's alignment mode. The longest item is the one that computes longest,
  // from its take to the first cycle of its end on offer, and the items after it in ID order
  // that ended before it are counted, because traceback merges in ID order.
  function automatic void align_report(string name, int rows, longint since, longint idle_empty_before,
                                       longint idle_held_before);
    int tile = -1;
    longint first_in[$];
    longint last_in[$];
    int count[$];
    foreach (align_intake[n]) begin
      if (align_intake[n] < since) continue;
      if (align_intake_id[n] == 0) begin
        tile++;
        first_in.push_back(align_intake[n]);
        last_in.push_back(align_intake[n]);
        count.push_back(0);
      end
      if (tile < 0) continue;
      last_in[tile] = align_intake[n];
      count[tile]++;
    end
    for (int t = 0; t <= tile; t++) begin
      longint mode_end = -1;
      longint next_start = (t < tile) ? first_in[t+1] : 64'h7fff_ffff_ffff_ffff;
      longint busy = 0;
      int longest_id = -1;
      int longest_len = 0;
      int longest_path = 0;
      longint longest_compute = 0;
      longint longest_end = 0;
      int behind = 0;
      longint compute = 0;
      longint last_end = 0;
      foreach (align_mode_end[n])
      if (align_mode_end[n] >= last_in[t] && mode_end < 0) mode_end = align_mode_end[n];
      foreach (items[n]) begin
        if (items[n].edit || items[n].taken < first_in[t] || items[n].taken >= next_start ||
            items[n].ended < 0)
          continue;
        busy += items[n].ended - items[n].taken;
        compute += item_compute(items[n]);
        if (items[n].ended > last_end) last_end = items[n].ended;
        if (item_compute(items[n]) > longest_compute) begin
          longest_compute = item_compute(items[n]);
          longest_id = items[n].id;
          longest_len = items[n].q_len;
          longest_path = items[n].p_len;
          longest_end = items[n].taken + longest_compute;
        end
      end
      $display("%s: alignment tile %0d: %0d items, %0.1f per row, intake span %0d cycles, %0.1f per item, drain %0d cycles after the last intake, last end %0d after it",
               name, t, count[t], real'(count[t]) / real'(rows), last_in[t] - first_in[t],
               real'(last_in[t] - first_in[t]) / real'(count[t]),
               (mode_end >= 0) ? mode_end - last_in[t] : -1, last_end - last_in[t]);
      foreach (items[n])
      if (!items[n].edit && items[n].taken >= first_in[t] && items[n].taken < next_start &&
          items[n].id > longest_id && items[n].ended >= 0 && items[n].taken + item_compute(
              items[n]
          ) < longest_end)
        behind++;
      $display("%s: alignment tile %0d: %0d busy row-cycles, %0d of them computing and %0d with an end on offer, longest item %0d computes %0d cycles (query %0d and path %0d bases), %0d later items end before it",
               name, t, busy, compute, busy - compute, longest_id, longest_compute, longest_len,
               longest_path, behind);
    end
    $display("%s: alignment mode idle row-cycles %0d with the scheduler empty, %0d with an item held",
             name, align_idle_empty - idle_empty_before, align_idle_held - idle_held_before);
  endfunction

  // ORDER BOUNDS
  // Makespan of the items on the rows when every item is free at the mode's first cycle and
  // each goes to the first free row, highest key first and equal keys in take order.
  function automatic longint list_schedule(hsl_tb_row_item picked[$], longint keys[$], int rows);
    longint order[$];
    longint free_at[] = new[rows];
    longint span = 0;
    foreach (picked[n]) order.push_back((keys[n] << 20) | longint'((1 << 20) - 1 - n));
    order.rsort();
    foreach (order[k]) begin
      int n = (1 << 20) - 1 - int'(order[k] & ((1 << 20) - 1));
      int row = 0;
      for (int r = 1; r < rows; r++) if (free_at[r] < free_at[row]) row = r;
      free_at[row] += picked[n].ended - picked[n].taken;
      if (free_at[row] > span) span = free_at[row];
    end
    return span;
  endfunction

  function automatic real row_figure(longint work, int rows, real cycles);
    return (cycles > 0) ? real'(work) / (real'(rows) * cycles) : 0.0;
  endfunction

  // The items of one tile in one mode, those taken from its first to its last cycle, against
  // the best figure any order of them could reach with their measured run times, and against
  // list schedules in take order, longest first and by keys known before an item runs.
  function automatic void order_report(string name, int tile, bit edit, int rows,
                                       longint first_cycle, longint last_cycle, longint cycles,
                                       longint busy);
    string mode = edit ? "edit-distance" : "alignment";
    hsl_tb_row_item picked[$];
    hsl_tb_row_item longest;
    longint work = 0;
    longint take_keys[$];
    longint run_keys[$];
    longint side_keys[$];
    longint gap_keys[$];
    longint spans[4];
    longint lengths[$];
    real bound_cycles;
    foreach (items[n]) begin
      if (items[n].edit != edit || items[n].ended < 0 || first_cycle < 0) continue;
      if (items[n].taken < first_cycle || items[n].taken > last_cycle) continue;
      picked.push_back(items[n]);
      work += items[n].ended - items[n].taken;
      if (longest == null || items[n].ended - items[n].taken > longest.ended - longest.taken)
        longest = items[n];
    end
    hsl_tb_pkg::hsl_tb_log::equal(work, busy, $sformatf(
                                  "%s: tile %0d %s mode busy row-cycles of its items against the tile probe",
                                  name, tile, mode));
    if (picked.size() == 0) begin
      $display("%s: tile %0d %s mode: no item ended", name, tile, mode);
      return;
    end

    // keys
    foreach (picked[n]) begin
      int longer = (picked[n].q_len > picked[n].p_len) ? picked[n].q_len : picked[n].p_len;
      int difference = (picked[n].q_len > picked[n].p_len) ? picked[n].q_len - picked[n].p_len :
          picked[n].p_len - picked[n].q_len;
      take_keys.push_back(0);
      run_keys.push_back(picked[n].ended - picked[n].taken);
      // with no edit at all the extension still walks the longer side base by base
      side_keys.push_back(longer);
      // unit costs lift the score to at least d = |q_len - p_len|, and the passes up to it cost roughly d*d/3 cycles
      gap_keys.push_back(longint'(difference) * difference + 3 * longer);
    end
    spans[0] = list_schedule(picked, take_keys, rows);
    spans[1] = list_schedule(picked, run_keys, rows);
    spans[2] = list_schedule(picked, side_keys, rows);
    spans[3] = list_schedule(picked, gap_keys, rows);
    // two of the rows + 1 longest items share a row
    foreach (picked[n]) lengths.push_back(picked[n].ended - picked[n].taken);
    lengths.rsort();
    bound_cycles = real'(work) / real'(rows);
    if (real'(lengths[0]) > bound_cycles) bound_cycles = real'(lengths[0]);
    if (lengths.size() > rows && real'(lengths[rows-1] + lengths[rows]) > bound_cycles)
      bound_cycles = real'(lengths[rows-1] + lengths[rows]);

    $display("%s: tile %0d %s mode: %0d items, %0d busy row-cycles, longest item %0d cycles (query %0d and path %0d bases) taken %0d cycles into the mode, %0d mode cycles, %0.3f",
             name, tile, mode, picked.size(), work, longest.ended - longest.taken, longest.q_len,
             longest.p_len, longest.taken - first_cycle, cycles, row_figure(work, rows, cycles));
    $display("%s: tile %0d %s mode: any order of these items needs at least %0.1f cycles, %0.3f",
             name, tile, mode, bound_cycles, row_figure(work, rows, bound_cycles));
    $display("%s: tile %0d %s mode: list schedules of %0d, %0d, %0d and %0d cycles in take order, longest first, longer side first and squared difference first",
             name, tile, mode, spans[0], spans[1], spans[2], spans[3]);
    $display("%s: tile %0d %s mode: measured %0.3f, any-order bound %0.3f, take-order estimate %0.3f, longest-first estimate %0.3f, longer-side estimate %0.3f, squared-difference estimate %0.3f",
             name, tile, mode, row_figure(work, rows, cycles),
             row_figure(work, rows, bound_cycles), row_figure(work, rows, spans[0]),
             row_figure(work, rows, spans[1]), row_figure(work, rows, spans[2]),
             row_figure(work, rows, spans[3]));
  endfunction
endpackage

// An alignment item ends with its handshake on the row's end stream and an edit-distance
// item with the handshake of its result into the array's result merge.
module hsl_tb_row_probe #(
    parameter int ROWS = 16,
    parameter int ITEM_W  // HSL_ITEM_W of the bound unit
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [       ROWS-1:0] seq_pea_item_valid,
    input logic [       ROWS-1:0] pea_seq_item_ready,
    input logic [     ITEM_W-1:0] seq_pea_item,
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
        if (pea_tbk_end_valid[r]) hsl_tb_row_pkg::offer_end(r, hsl_tb_row_pkg::cycle);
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
          item.p_len = int'(seq_pea_item[HSL_ITEM_P_LEN_LSB+:HSL_ITEM_LEN_W]);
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

// Supply of alignment items at the scheduler, and the rows left idle in alignment mode.
module hsl_tb_row_align_probe #(
    parameter int ROWS = 16,
    parameter int ITEM_W  // HSL_ITEM_W of the bound unit
) (
    input logic            clk,
    input logic            rst_n,
    input logic [     1:0] seq_pea_mode,
    input logic            flt_seq_item_valid,
    input logic            seq_flt_item_ready,
    input logic [ITEM_W-1:0] flt_seq_item,
    input logic [ROWS-1:0] pea_seq_row_busy,
    input logic            items_idle
);
  `include "hsl_if.vh"
  localparam int MODE_ALIGN = 1;

  logic [1:0] mode_q;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int idle = ROWS - $countones(pea_seq_row_busy);
      if (seq_pea_mode == MODE_ALIGN) begin
        if (items_idle) hsl_tb_row_pkg::align_idle_empty += idle;
        else hsl_tb_row_pkg::align_idle_held += idle;
      end
      if (mode_q == MODE_ALIGN && seq_pea_mode != MODE_ALIGN)
        hsl_tb_row_pkg::align_mode_end.push_back(hsl_tb_row_pkg::cycle - 1);
      if (flt_seq_item_valid && seq_flt_item_ready && !flt_seq_item[HSL_ITEM_EDIT_BIT]) begin
        hsl_tb_row_pkg::align_intake.push_back(hsl_tb_row_pkg::cycle);
        hsl_tb_row_pkg::align_intake_id.push_back(
            int'(flt_seq_item[HSL_ITEM_ID_LSB+:HSL_ITEM_ID_W]));
      end
      if (flt_seq_item_valid && seq_flt_item_ready && flt_seq_item[HSL_ITEM_EDIT_BIT])
        hsl_tb_row_pkg::edit_intake.push_back(hsl_tb_row_pkg::cycle);
    end
    mode_q <= seq_pea_mode;
  end
endmodule

bind hsl_pea hsl_tb_row_probe #(
    .ROWS  (ROWS),
    .ITEM_W(HSL_ITEM_W)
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

bind hsl_seq hsl_tb_row_align_probe #(
    .ROWS  (ROWS),
    .ITEM_W(HSL_ITEM_W)
) u_hsl_tb_row_align_probe (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_pea_mode      (seq_pea_mode),
    .flt_seq_item_valid(flt_seq_item_valid),
    .seq_flt_item_ready(seq_flt_item_ready),
    .flt_seq_item      (flt_seq_item),
    .pea_seq_row_busy  (pea_seq_row_busy),
    .items_idle        (items_idle)
);

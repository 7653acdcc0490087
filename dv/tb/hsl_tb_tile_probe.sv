// Alignment and edit-distance mode figures of every tile, from the array's ports.

package hsl_tb_tile_pkg;
  class hsl_tb_tile_figures;
    int parity = -1;
    longint mode_cycles[4];
    longint mode_busy[4];
    longint end_wait;  // row-cycles with an end that traceback does not take
    longint ring_wait;  // row-cycles with an allocation of ring words waiting
    longint gpf_wait;  // path-finder wait before and during the tile's runs
    longint first_cycle[4];  // first cycle of each mode, -1 for none
    longint last_cycle[4];

    function new();
      foreach (first_cycle[m]) begin
        first_cycle[m] = -1;
        last_cycle[m]  = -1;
      end
    endfunction
  endclass

  hsl_tb_tile_figures tiles[$];  // in the order of their runs since time 0

  // RUN OPEN NOW
  // A run is a stretch of cycles in one of the two modes. Every run holds the items of one
  // tile, because a mode switch comes between the runs of two tiles.
  int run_mode;
  hsl_tb_tile_figures run = new();
  hsl_tb_tile_figures pending = new();  // waits since the last run closed

  // Adds the open run and the waits before it to the tile of its parity. A run in which no
  // item was taken goes to the tile before it.
  function automatic void close_run();
    hsl_tb_tile_figures tile;
    if (run_mode == 1 || run_mode == 2) begin
      if (tiles.size() == 0 || (run.parity >= 0 && tiles[$].parity != run.parity)) begin
        tile = new();
        tile.parity = run.parity;
        tiles.push_back(tile);
      end
      tile = tiles[$];
      if (tile.parity < 0) tile.parity = run.parity;
      foreach (tile.mode_cycles[m]) begin
        tile.mode_cycles[m] += run.mode_cycles[m];
        tile.mode_busy[m] += run.mode_busy[m];
        if (tile.first_cycle[m] < 0) tile.first_cycle[m] = run.first_cycle[m];
        if (run.last_cycle[m] >= 0) tile.last_cycle[m] = run.last_cycle[m];
      end
      tile.end_wait += run.end_wait + pending.end_wait;
      tile.ring_wait += run.ring_wait + pending.ring_wait;
      tile.gpf_wait += run.gpf_wait + pending.gpf_wait;
      pending = new();
    end
    run = new();
    run_mode = 0;
  endfunction
endpackage

module hsl_tb_tile_probe #(
    parameter int ROWS = 16,
    parameter int ITEM_W  // HSL_ITEM_W of the bound unit
) (
    input logic            clk,
    input logic            rst_n,
    input logic [ROWS-1:0] seq_pea_item_valid,
    input logic [ROWS-1:0] pea_seq_item_ready,
    input logic [ITEM_W-1:0] seq_pea_item,
    input logic [ROWS-1:0] pea_spad_alloc_valid,
    input logic [ROWS-1:0] spad_pea_alloc_ready,
    input logic [     1:0] pea_prf_mode
);
  `include "hsl_if.vh"

  longint cycle;  // rising edges since time 0, as hsl_tb_row_pkg counts them
  longint end_seen;
  longint gpf_seen;

  // The wait tallies of the other probes move in the same edge, so a wait can land in the
  // neighbouring cycle, and the per-tile sums still add up to the job's.
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      automatic int mode = int'(pea_prf_mode);
      automatic int busy = 0;
      automatic longint end_delta;
      automatic longint gpf_delta;
      automatic longint ring = $countones(pea_spad_alloc_valid & ~spad_pea_alloc_ready);
      automatic hsl_tb_tile_pkg::hsl_tb_tile_figures target;
      for (int r = 0; r < ROWS; r++)
      if (hsl_tb_prf_pkg::items_taken[r] > hsl_tb_prf_pkg::align_ends[r]
          + hsl_tb_prf_pkg::edit_ends[r])
        busy++;

      // counter clears restart the path-finder tally
      if (hsl_tb_prf_pkg::gpf_wait < gpf_seen) gpf_seen = 0;
      end_delta = hsl_tb_tbk_pkg::end_wait - end_seen;
      gpf_delta = hsl_tb_prf_pkg::gpf_wait - gpf_seen;
      end_seen  = hsl_tb_tbk_pkg::end_wait;
      gpf_seen  = hsl_tb_prf_pkg::gpf_wait;

      // runs
      if (mode != hsl_tb_tile_pkg::run_mode) begin
        hsl_tb_tile_pkg::close_run();
        hsl_tb_tile_pkg::run_mode = mode;
      end
      target = (mode == 1 || mode == 2) ? hsl_tb_tile_pkg::run : hsl_tb_tile_pkg::pending;
      target.mode_cycles[mode]++;
      target.mode_busy[mode] += busy;
      target.end_wait += end_delta;
      target.ring_wait += ring;
      target.gpf_wait += gpf_delta;
      if (target.first_cycle[mode] < 0) target.first_cycle[mode] = cycle;
      target.last_cycle[mode] = cycle;
      for (int r = 0; r < ROWS; r++)
      if (seq_pea_item_valid[r] && pea_seq_item_ready[r] && hsl_tb_tile_pkg::run.parity < 0)
        hsl_tb_tile_pkg::run.parity = int'(seq_pea_item[HSL_ITEM_PARITY_BIT]);
    end
  end
endmodule

bind hsl_pea hsl_tb_tile_probe #(
    .ROWS  (ROWS),
    .ITEM_W(HSL_ITEM_W)
) u_hsl_tb_tile_probe (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_pea_item_valid  (seq_pea_item_valid),
    .pea_seq_item_ready  (pea_seq_item_ready),
    .seq_pea_item        (seq_pea_item),
    .pea_spad_alloc_valid(pea_spad_alloc_valid),
    .spad_pea_alloc_ready(spad_pea_alloc_ready),
    .pea_prf_mode        (pea_prf_mode)
);

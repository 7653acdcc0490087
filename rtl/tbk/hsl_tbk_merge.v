// Traceback merger: takes the walked items in item order, two runs a cycle, and joins runs across items.
module hsl_tbk_merge #(
    parameter integer WALKERS = 4
) (
    clk,
    rst_n,
    discard,
    clear,
    in_valid,
    in_ready,
    in_runs,
    in_item,
    in_last,
    in_pen,
    tile_end,
    next_id,
    item_done,
    run_valid,
    run_ready,
    run,
    pen_valid,
    pen_ready,
    pen
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  localparam integer OP_W = HSL_CIGAR_OP_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam integer RUN_LEN_W = HSL_CIGAR_LEN_W;
  localparam integer RUN_W = OP_W + LEN_W;
  localparam integer ENTRY_W = 2 * RUN_W + 1;
  localparam integer PICK_W = (WALKERS > 1) ? $clog2(WALKERS) : 1;
  localparam integer PICK_PAD = (1 << PICK_W) - WALKERS;  // unused pick codes
  localparam [WALKERS-1:0] PICK_ONE = 1;

  input wire clk;
  input wire rst_n;

  // TILE CONTROL
  input wire discard;
  input wire clear;

  // WALKED ITEMS
  input wire [WALKERS-1:0] in_valid;
  output wire [WALKERS-1:0] in_ready;
  input wire [WALKERS*ENTRY_W-1:0] in_runs;
  input wire [WALKERS*HSL_ITEM_ID_W-1:0] in_item;
  input wire [WALKERS-1:0] in_last;
  input wire [WALKERS*HSL_IPEN_W-1:0] in_pen;
  output wire tile_end;
  output wire [HSL_ITEM_ID_W-1:0] next_id;  // the item the merger takes or waits for
  output wire item_done;  // the end entry of next_id is taken

  // CIGAR RUNS, TWO A TRANSFER, AND ITEM PENALTIES
  output wire run_valid;
  input wire run_ready;
  output wire [2*HSL_CRUN_W-1:0] run;
  output wire pen_valid;
  input wire pen_ready;
  output wire [HSL_IPEN_W-1:0] pen;

  // ITEM SELECT
  // The next item is held by at most one walker. Walkers hold items in any
  // order, so the ID alone picks the walker.
  reg     [HSL_ITEM_ID_W-1:0] next_id_q;
  reg     [      WALKERS-1:0] hit;
  reg     [       PICK_W-1:0] pick;
  reg                         pick_any;
  integer                     i;

  always @(*) begin
    pick     = {PICK_W{1'b0}};
    pick_any = 1'b0;
    for (i = WALKERS - 1; i >= 0; i = i - 1) begin
      hit[i] = in_valid[i] && (in_item[i*HSL_ITEM_ID_W+:HSL_ITEM_ID_W] == next_id_q);
      if (hit[i]) begin
        pick     = i[PICK_W-1:0];
        pick_any = 1'b1;
      end
    end
  end

  // The walker select indexes copies padded to every pick code.
  wire [(WALKERS+PICK_PAD)*ENTRY_W-1:0] runs_pad;
  wire [WALKERS+PICK_PAD-1:0] last_pad;
  wire [(WALKERS+PICK_PAD)*HSL_IPEN_W-1:0] pen_pad;

  assign runs_pad = {{(PICK_PAD * ENTRY_W) {1'b0}}, in_runs};
  assign last_pad = {{PICK_PAD{1'b0}}, in_last};
  assign pen_pad  = {{(PICK_PAD * HSL_IPEN_W) {1'b0}}, in_pen};

  // Runs of one entry always differ in operation, so only the first can
  // join the run held from the item before.
  wire             entry_end;
  wire [ OP_W-1:0] second_op;
  wire [LEN_W-1:0] second_len;
  wire [ OP_W-1:0] first_op;
  wire [LEN_W-1:0] first_len;
  wire             entry_last;
  wire             first_valid;
  wire             second_valid;

  assign {entry_end, second_op, second_len, first_op, first_len} = runs_pad[pick*ENTRY_W+:ENTRY_W];
  assign entry_last = last_pad[pick];
  assign first_valid = (first_len != {LEN_W{1'b0}});
  assign second_valid = (second_len != {LEN_W{1'b0}});

  // MERGE
  // The last run seen is held until the next one shows whether it goes on,
  // and the last run of the tile waits until the last item has ended.
  reg                      pend_valid_q;
  reg  [         OP_W-1:0] pend_op_q;
  reg  [    RUN_LEN_W-1:0] pend_len_q;
  reg  [HSL_ITEM_ID_W-1:0] pend_item_q;
  reg                      pend_end_q;
  reg                      flush_q;
  reg                      out_valid_q;
  reg  [ 2*HSL_CRUN_W-1:0] out_q;
  reg                      pen_valid_q;
  reg  [   HSL_IPEN_W-1:0] pen_q;

  wire                     out_free;
  wire                     pen_free;
  wire                     first_joins;
  wire                     take;
  wire                     flush_fire;
  wire [    RUN_LEN_W-1:0] joined_len;
  wire [   HSL_CRUN_W-1:0] pend_run;
  wire [   HSL_CRUN_W-1:0] first_run;

  assign out_free = !out_valid_q || run_ready || discard;
  assign pen_free = !pen_valid_q || pen_ready || discard;
  assign first_joins = pend_valid_q && first_valid && (pend_op_q == first_op);
  assign take = pick_any && out_free && pen_free && !flush_q && !discard;
  assign flush_fire = flush_q && out_free;
  assign in_ready = take ? (PICK_ONE << pick) : {WALKERS{1'b0}};
  assign joined_len = pend_len_q + {{(RUN_LEN_W - LEN_W) {1'b0}}, first_len};

  // Runs that leave: the held run, joined with the first when they match,
  // and the first run when the second follows it. A joined run goes on in
  // the current item, so it neither ends an item nor keeps the old item ID.
  assign pend_run = first_joins ? {1'b0, 1'b0, next_id_q, joined_len, pend_op_q} :
      {1'b0, pend_end_q, pend_item_q, pend_len_q, pend_op_q};
  assign first_run = {1'b0, 1'b0, next_id_q, {{(RUN_LEN_W - LEN_W) {1'b0}}, first_len}, first_op};

  reg                 emit_pend;
  reg                 emit_first;
  reg                 hold_pend;
  reg [     OP_W-1:0] hold_op;
  reg [RUN_LEN_W-1:0] hold_len;

  always @(*) begin
    emit_pend  = 1'b0;
    emit_first = 1'b0;
    hold_pend  = pend_valid_q;
    hold_op    = pend_op_q;
    hold_len   = pend_len_q;
    if (second_valid) begin
      // the second run is held, everything before it leaves
      emit_pend  = pend_valid_q;
      emit_first = !first_joins;
      hold_pend  = 1'b1;
      hold_op    = second_op;
      hold_len   = {{(RUN_LEN_W - LEN_W) {1'b0}}, second_len};
    end else if (first_valid) begin
      emit_pend = pend_valid_q && !first_joins;
      hold_pend = 1'b1;
      hold_op   = first_op;
      hold_len  = first_joins ? joined_len : {{(RUN_LEN_W - LEN_W) {1'b0}}, first_len};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_id_q    <= {HSL_ITEM_ID_W{1'b0}};
      pend_valid_q <= 1'b0;
      pend_op_q    <= {OP_W{1'b0}};
      pend_len_q   <= {RUN_LEN_W{1'b0}};
      pend_item_q  <= {HSL_ITEM_ID_W{1'b0}};
      pend_end_q   <= 1'b0;
      flush_q      <= 1'b0;
      out_valid_q  <= 1'b0;
      out_q        <= {(2 * HSL_CRUN_W) {1'b0}};
      pen_valid_q  <= 1'b0;
      pen_q        <= {HSL_IPEN_W{1'b0}};
    end else if (clear) begin
      next_id_q    <= {HSL_ITEM_ID_W{1'b0}};
      pend_valid_q <= 1'b0;
      pend_end_q   <= 1'b0;
      flush_q      <= 1'b0;
      out_valid_q  <= 1'b0;
      pen_valid_q  <= 1'b0;
    end else begin
      if (out_valid_q && (run_ready || discard)) begin
        out_valid_q <= 1'b0;
      end
      if (pen_valid_q && (pen_ready || discard)) begin
        pen_valid_q <= 1'b0;
      end

      if (take) begin
        pend_valid_q <= hold_pend;
        pend_op_q    <= hold_op;
        pend_len_q   <= hold_len;
        if (first_valid) begin
          pend_item_q <= next_id_q;
          pend_end_q  <= entry_end;
        end else if (entry_end) begin
          pend_end_q <= pend_valid_q;
        end

        // The held run always leaves before the first run of the entry.
        if (emit_pend || emit_first) begin
          out_valid_q <= 1'b1;
          if (emit_pend) begin
            out_q[0+:HSL_CRUN_W] <= pend_run;
            out_q[HSL_CRUN_W+:HSL_CRUN_W] <= emit_first ? first_run : {HSL_CRUN_W{1'b0}};
          end else begin
            out_q[0+:HSL_CRUN_W] <= first_run;
            out_q[HSL_CRUN_W+:HSL_CRUN_W] <= {HSL_CRUN_W{1'b0}};
          end
        end

        if (entry_end) begin
          next_id_q   <= next_id_q + {{(HSL_ITEM_ID_W - 1) {1'b0}}, 1'b1};
          pen_valid_q <= 1'b1;
          pen_q       <= pen_pad[pick*HSL_IPEN_W+:HSL_IPEN_W];
          if (entry_last) begin
            flush_q <= 1'b1;
          end
        end
      end

      if (flush_fire) begin
        flush_q      <= 1'b0;
        pend_valid_q <= 1'b0;
        pend_end_q   <= 1'b0;
        out_valid_q  <= pend_valid_q;
        out_q        <= {{HSL_CRUN_W{1'b0}}, 1'b1, 1'b1, pend_item_q, pend_len_q, pend_op_q};
      end
    end
  end

  assign run_valid = out_valid_q && !discard;
  assign run = out_q;
  assign pen_valid = pen_valid_q && !discard;
  assign pen = pen_q;
  assign tile_end = flush_fire;
  assign next_id = next_id_q;
  assign item_done = take && entry_end;

endmodule

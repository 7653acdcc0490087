// Traceback: walkers that take the end of any row, merged in item order.
module hsl_tbk #(
    parameter integer ROWS    = 16,
    parameter integer WALKERS = (ROWS + 3) / 4
) (
    clk,
    rst_n,
    cmd_job_ctx,
    seq_xcmd,
    seq_tbk_cmd_valid,
    tbk_seq_cmd_ready,
    tbk_seq_done_valid,
    seq_tbk_done_ready,
    pea_tbk_end_valid,
    tbk_pea_end_ready,
    pea_tbk_end,
    pea_tbk_row_busy,
    tbk_spad_req,
    tbk_spad_row,
    tbk_spad_region,
    tbk_spad_addr,
    spad_tbk_rvalid,
    spad_tbk_rdata,
    tbk_spad_free_valid,
    tbk_spad_free_row,
    tbk_spad_free_words,
    tbk_flt_run_valid,
    flt_tbk_run_ready,
    tbk_flt_run,
    tbk_flt_pen_valid,
    flt_tbk_pen_ready,
    tbk_flt_pen
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_spad_word.vh"
  `include "hsl_tbk_store.vh"

  input wire clk;
  input wire rst_n;

  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;

  // EXECUTE CONTROL
  // Only the operation and the job slot of a command are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_XCMD_W-1:0] seq_xcmd;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_tbk_cmd_valid;
  output wire tbk_seq_cmd_ready;
  output wire tbk_seq_done_valid;
  input wire seq_tbk_done_ready;

  // ALIGNMENT ENDS, ONE STREAM PER ROW
  input wire [ROWS-1:0] pea_tbk_end_valid;
  output wire [ROWS-1:0] tbk_pea_end_ready;
  input wire [HSL_AEND_W*ROWS-1:0] pea_tbk_end;
  input wire [ROWS-1:0] pea_tbk_row_busy;

  // SCRATCHPAD, ONE PORT PER WALKER
  output wire [WALKERS-1:0] tbk_spad_req;
  output wire [WALKERS*HSL_ROW_ID_W-1:0] tbk_spad_row;
  output wire [WALKERS*HSL_SPAD_REGION_SEL_W-1:0] tbk_spad_region;
  output wire [WALKERS*HSL_SPAD_WORD_ADDR_W-1:0] tbk_spad_addr;
  input wire [WALKERS-1:0] spad_tbk_rvalid;
  input wire [WALKERS*HSL_SPAD_WORD_W-1:0] spad_tbk_rdata;
  output wire [WALKERS-1:0] tbk_spad_free_valid;
  output wire [WALKERS*HSL_ROW_ID_W-1:0] tbk_spad_free_row;
  output wire [WALKERS*HSL_SPAD_FREE_W-1:0] tbk_spad_free_words;

  // CIGAR RUNS AND ITEM PENALTIES
  output wire tbk_flt_run_valid;
  input wire flt_tbk_run_ready;
  output wire [2*HSL_CRUN_W-1:0] tbk_flt_run;  // two runs, the second absent when of length 0
  output wire tbk_flt_pen_valid;
  input wire flt_tbk_pen_ready;
  output wire [HSL_IPEN_W-1:0] tbk_flt_pen;

  localparam integer ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;  // row select bits of this build
  localparam integer JOB_CTX_ALL_W = (1 << HSL_SLOT_W) * HSL_JCTX_W;  // padded to every slot code
  localparam integer WALK_SEL_W = (WALKERS > 1) ? $clog2(WALKERS) : 1;
  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer RUN_ENTRY_W = 2 * (HSL_CIGAR_OP_W + HSL_ITEM_LEN_W) + 1;
  localparam integer END_DEPTH = 4;
  localparam integer END_COUNT_W = $clog2(END_DEPTH + 1);
  localparam integer ID_W = HSL_ITEM_ID_W;
  localparam integer WINDOW_W = HSL_TBK_WINDOW_W;

  integer                     i;

  // COMMANDS
  reg                         align_open_q;
  reg                         release_q;
  reg     [   HSL_SLOT_W-1:0] job_slot_q;
  reg                         done_align_q;
  reg                         done_release_q;

  wire    [     HSL_OP_W-1:0] cmd_op;
  wire                        cmd_take;
  wire                        release_done;
  wire                        walkers_idle;
  wire                        merge_tile_end;
  // Only the gap penalties of the job context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [JOB_CTX_ALL_W-1:0] job_ctx_all;
  wire    [   HSL_JCTX_W-1:0] job_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [    HSL_PEN_W-1:0] pen_o1;
  reg     [    HSL_PEN_W-1:0] pen_e1;
  reg     [    HSL_PEN_W-1:0] pen_o2;
  reg     [    HSL_PEN_W-1:0] pen_e2;

  assign cmd_op = seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W];
  assign tbk_seq_cmd_ready = !release_q && !done_align_q && !done_release_q;
  assign cmd_take = seq_tbk_cmd_valid && tbk_seq_cmd_ready;
  assign tbk_seq_done_valid = done_align_q || done_release_q;

  // Slot codes past the last job read zeros, so the select stays inside the vector.
  assign job_ctx_all = {{((1 << HSL_SLOT_W) - HSL_NUM_SLOTS) * HSL_JCTX_W{1'b0}}, cmd_job_ctx};
  assign job_ctx = job_ctx_all[job_slot_q*HSL_JCTX_W+:HSL_JCTX_W];

  // The penalties are registered to keep the slot select out of the walkers'
  // multiplies. They are valid two cycles after ALIGN is taken, and a walker
  // copies the extension penalties in the cycle after it takes an item, which
  // is two cycles after ALIGN at the earliest.
  always @(posedge clk) begin
    pen_o1 <= job_ctx[HSL_JD_O1_LSB+:HSL_PEN_W];
    pen_e1 <= job_ctx[HSL_JD_E1_LSB+:HSL_PEN_W];
    pen_o2 <= job_ctx[HSL_JD_O2_LSB+:HSL_PEN_W];
    pen_e2 <= job_ctx[HSL_JD_E2_LSB+:HSL_PEN_W];
  end

  // ROW END QUEUES
  // Rows end out of order and each row's ends arrive in item order, so the
  // head of a queue is that row's oldest untraced end.
  wire [           ROWS-1:0] head_valid;
  wire [HSL_AEND_W*ROWS-1:0] head_data;
  reg  [           ROWS-1:0] slot_hit;
  reg  [      ROW_SEL_W-1:0] pick_row;
  reg                        pick_any;
  wire [     HSL_AEND_W-1:0] pick_end;
  wire [        WALKERS-1:0] walk_in_ready;
  wire [        WALKERS-1:0] walk_pick;
  wire                       pick_walker_ready;
  wire                       item_take;
  // Only the store and the bound checker read the merger's item.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  HSL_ITEM_ID_W-1:0] merge_next_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           ROWS-1:0] row_held;
  reg  [           ROWS-1:0] head_low;
  reg  [           ROWS-1:0] head_in_window;
  reg  [           ID_W-1:0] head_id;
  // Only the bits above the window decide.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [           ID_W-1:0] head_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     WALK_SEL_W-1:0] walk_free_pick;
  reg  [     WALK_SEL_W+1:0] walk_free_count;
  wire                       walk_spare;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_end
      // Occupancy is not needed, the queue's own ready is the row's ready.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [END_COUNT_W-1:0] count;
      /* verilator lint_on UNUSEDSIGNAL */

      hsl_fifo #(
          .WIDTH(HSL_AEND_W),
          .DEPTH(END_DEPTH)
      ) u_end (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (pea_tbk_end_valid[row]),
          .in_ready (tbk_pea_end_ready[row]),
          .in_data  (pea_tbk_end[row*HSL_AEND_W+:HSL_AEND_W]),
          .out_valid(head_valid[row]),
          .out_ready(item_take && (pick_row == row)),
          .out_data (head_data[row*HSL_AEND_W+:HSL_AEND_W]),
          .count    (count)
      );
    end
  endgenerate

  // LOWEST ITEM NOT YET WALKED
  // A dispatch sets its item's flag, and the pointer passes one set flag per
  // cycle. While it lags, no head matches it, which is safe because the
  // reserved walker then only waits longer.
  reg  [HSL_TBK_WINDOW-1:0] walked_q;
  reg  [          ID_W-1:0] low_q;
  wire [      WINDOW_W-1:0] low_index;
  wire [      WINDOW_W-1:0] pick_index;
  wire                      window_clear;

  assign low_index = low_q[WINDOW_W-1:0];
  assign pick_index = pick_end[HSL_AEND_ID_LSB+:WINDOW_W];
  assign window_clear = release_q || release_done || (cmd_take && (cmd_op == HSL_OP_ALIGN));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q <= {HSL_TBK_WINDOW{1'b0}};
      low_q    <= {ID_W{1'b0}};
    end else if (window_clear) begin
      walked_q <= {HSL_TBK_WINDOW{1'b0}};
      low_q    <= {ID_W{1'b0}};
    end else begin
      if (walked_q[low_index]) begin
        walked_q[low_index] <= 1'b0;
        low_q               <= low_q + {{(ID_W - 1) {1'b0}}, 1'b1};
      end
      if (item_take) begin
        walked_q[pick_index] <= 1'b1;
      end
    end
  end

  // ITEM DISPATCH
  // Any free walker takes the end of any row that no walker holds. The
  // lowest item not yet walked goes first. Any other end needs two free
  // walkers, so one walker stays for that item while the others hold later
  // items that wait for room in the store. In RELEASE every queued end goes
  // in any order and is freed without a walk.
  always @(*) begin
    walk_free_pick  = {WALK_SEL_W{1'b0}};
    walk_free_count = {(WALK_SEL_W + 2) {1'b0}};
    for (i = WALKERS - 1; i >= 0; i = i - 1) begin
      if (walk_in_ready[i]) begin
        walk_free_pick  = i[WALK_SEL_W-1:0];
        walk_free_count = walk_free_count + 1'b1;
      end
    end
  end

  assign walk_spare = (walk_free_count > 1);

  always @(*) begin
    for (i = 0; i < ROWS; i = i + 1) begin
      head_id = head_data[i*HSL_AEND_W+HSL_AEND_ID_LSB+:ID_W];
      head_ahead = head_id - low_q;
      head_low[i] = head_valid[i] && !row_held[i] && (head_id == low_q);
      head_in_window[i] = (head_ahead[ID_W-1:WINDOW_W] == {(ID_W - WINDOW_W) {1'b0}});
      slot_hit[i] = head_valid[i] && !row_held[i] &&
          (release_q || (walk_spare && head_in_window[i]));
    end
    pick_row = {ROW_SEL_W{1'b0}};
    pick_any = 1'b0;
    for (i = ROWS - 1; i >= 0; i = i - 1) begin
      if (slot_hit[i]) begin
        pick_row = i[ROW_SEL_W-1:0];
        pick_any = 1'b1;
      end
    end
    if (!release_q) begin
      for (i = ROWS - 1; i >= 0; i = i - 1) begin
        if (head_low[i]) begin
          pick_row = i[ROW_SEL_W-1:0];
          pick_any = 1'b1;
        end
      end
    end
  end

  assign pick_end = head_data[pick_row*HSL_AEND_W+:HSL_AEND_W];
  assign pick_walker_ready = (walk_in_ready != {WALKERS{1'b0}});
  assign item_take = pick_any && pick_walker_ready && (align_open_q || release_q);

  // RING TAILS
  // The walker of a row's item frees its words before the row's next end can
  // be dispatched, so the copy of the tail is current at every dispatch.
  reg [AW-1:0] tail_q[0:ROWS-1];
  wire [AW-1:0] pick_tail;

  assign pick_tail = tail_q[pick_row];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < ROWS; i = i + 1) begin
        tail_q[i] <= {AW{1'b0}};
      end
    end else begin
      for (i = 0; i < WALKERS; i = i + 1) begin
        if (tbk_spad_free_valid[i]) begin
          tail_q[tbk_spad_free_row[i*HSL_ROW_ID_W+:ROW_SEL_W]] <=
              tail_q[tbk_spad_free_row[i*HSL_ROW_ID_W+:ROW_SEL_W]] +
              tbk_spad_free_words[i*HSL_SPAD_FREE_W+:AW];
        end
      end
    end
  end

  // WALKERS
  wire [              WALKERS-1:0] walk_idle;
  wire [              WALKERS-1:0] walk_out_valid;
  wire [              WALKERS-1:0] walk_out_ready;
  wire [  WALKERS*RUN_ENTRY_W-1:0] walk_out_run;
  wire [WALKERS*HSL_ITEM_ID_W-1:0] walk_out_item;
  wire [              WALKERS-1:0] walk_out_last;
  wire [   WALKERS*HSL_IPEN_W-1:0] walk_out_pen;
  wire [              WALKERS-1:0] walk_hold;

  genvar walker;
  generate
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_walk
      wire take_here;

      assign walk_pick[walker] = (walk_free_pick == walker);
      assign take_here = item_take && walk_pick[walker];

      hsl_tbk_walk u_walk (
          .clk        (clk),
          .rst_n      (rst_n),
          .pen_o1     (pen_o1),
          .pen_e1     (pen_e1),
          .pen_o2     (pen_o2),
          .pen_e2     (pen_e2),
          .in_valid   (take_here),
          .in_ready   (walk_in_ready[walker]),
          .in_end     (pick_end),
          .in_tail    (pick_tail),
          .in_release (release_q),
          .discard    (release_q),
          .idle       (walk_idle[walker]),
          .hold       (walk_hold[walker]),
          .spad_req   (tbk_spad_req[walker]),
          .spad_row   (tbk_spad_row[walker*HSL_ROW_ID_W+:HSL_ROW_ID_W]),
          .spad_region(tbk_spad_region[walker*HSL_SPAD_REGION_SEL_W+:HSL_SPAD_REGION_SEL_W]),
          .spad_addr  (tbk_spad_addr[walker*HSL_SPAD_WORD_ADDR_W+:HSL_SPAD_WORD_ADDR_W]),
          .spad_rvalid(spad_tbk_rvalid[walker]),
          .spad_rdata (spad_tbk_rdata[walker*HSL_SPAD_WORD_W+:HSL_SPAD_WORD_W]),
          .free_valid (tbk_spad_free_valid[walker]),
          .free_row   (tbk_spad_free_row[walker*HSL_ROW_ID_W+:HSL_ROW_ID_W]),
          .free_words (tbk_spad_free_words[walker*HSL_SPAD_FREE_W+:HSL_SPAD_FREE_W]),
          .out_valid  (walk_out_valid[walker]),
          .out_ready  (walk_out_ready[walker]),
          .out_runs   (walk_out_run[walker*RUN_ENTRY_W+:RUN_ENTRY_W]),
          .out_item   (walk_out_item[walker*HSL_ITEM_ID_W+:HSL_ITEM_ID_W]),
          .out_last   (walk_out_last[walker]),
          .out_pen    (walk_out_pen[walker*HSL_IPEN_W+:HSL_IPEN_W])
      );
    end
  endgenerate

  assign walkers_idle = (walk_idle == {WALKERS{1'b1}});

  // A walker holds its row from the take to the free of the item's words.
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_held
      reg held;

      always @(*) begin
        held = 1'b0;
        for (i = 0; i < WALKERS; i = i + 1) begin
          if (walk_hold[i] && (tbk_spad_row[i*HSL_ROW_ID_W+:ROW_SEL_W] == row)) begin
            held = 1'b1;
          end
        end
      end

      assign row_held[row] = held;
    end
  endgenerate

  // WALKED-RUN STORE AND MERGER
  // The bound checker reads the store side of the merger input in every
  // build, so the one-walker build holds it at rest.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   store_out_valid;
  wire                   store_out_ready;
  wire [RUN_ENTRY_W-1:0] store_out_run;
  wire                   store_holds_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   store_idle;
  wire [    WALKERS-1:0] store_walk_ready;
  wire [    WALKERS-1:0] merge_walk_ready;
  wire                   merge_clear;

  assign merge_clear = release_done || (cmd_take && (cmd_op == HSL_OP_ALIGN));
  assign walk_out_ready = store_walk_ready | merge_walk_ready;

  generate
    if (WALKERS > 1) begin : g_store
      // A walker's item goes to the merger straight only while the store
      // holds none of it, so a partly stored item leaves in order.
      wire [HSL_ITEM_ID_W-1:0] store_out_item;
      wire                     store_out_last;
      wire [   HSL_IPEN_W-1:0] store_out_pen;
      wire                     merge_item_done;

      hsl_tbk_store #(
          .WALKERS(WALKERS)
      ) u_store (
          .clk       (clk),
          .rst_n     (rst_n),
          .discard   (release_q),
          .clear     (merge_clear),
          .next_id   (merge_next_id),
          .item_done (merge_item_done),
          .walk_valid(walk_out_valid),
          .walk_ready(store_walk_ready),
          .walk_runs (walk_out_run),
          .walk_item (walk_out_item),
          .walk_last (walk_out_last),
          .walk_pen  (walk_out_pen),
          .out_valid (store_out_valid),
          .out_ready (store_out_ready),
          .out_runs  (store_out_run),
          .out_item  (store_out_item),
          .out_last  (store_out_last),
          .out_pen   (store_out_pen),
          .holds_next(store_holds_next),
          .idle      (store_idle)
      );

      // Input 0 is the store, and input w + 1 is walker w.
      hsl_tbk_merge #(
          .WALKERS(WALKERS + 1)
      ) u_merge (
          .clk      (clk),
          .rst_n    (rst_n),
          .discard  (release_q),
          .clear    (merge_clear),
          .in_valid ({walk_out_valid & {WALKERS{!store_holds_next}}, store_out_valid}),
          .in_ready ({merge_walk_ready, store_out_ready}),
          .in_runs  ({walk_out_run, store_out_run}),
          .in_item  ({walk_out_item, store_out_item}),
          .in_last  ({walk_out_last, store_out_last}),
          .in_pen   ({walk_out_pen, store_out_pen}),
          .tile_end (merge_tile_end),
          .next_id  (merge_next_id),
          .item_done(merge_item_done),
          .run_valid(tbk_flt_run_valid),
          .run_ready(flt_tbk_run_ready),
          .run      (tbk_flt_run),
          .pen_valid(tbk_flt_pen_valid),
          .pen_ready(flt_tbk_pen_ready),
          .pen      (tbk_flt_pen)
      );
    end else begin : g_direct
      // A lone walker takes only the lowest item not yet walked, which is
      // the merger's, so nothing is ever stored.
      assign store_out_valid  = 1'b0;
      assign store_out_ready  = 1'b0;
      assign store_out_run    = {RUN_ENTRY_W{1'b0}};
      assign store_holds_next = 1'b0;
      assign store_idle       = 1'b1;
      assign store_walk_ready = {WALKERS{1'b0}};

      /* verilator lint_off PINCONNECTEMPTY */
      hsl_tbk_merge #(
          .WALKERS(WALKERS)
      ) u_merge (
          .clk      (clk),
          .rst_n    (rst_n),
          .discard  (release_q),
          .clear    (merge_clear),
          .in_valid (walk_out_valid),
          .in_ready (merge_walk_ready),
          .in_runs  (walk_out_run),
          .in_item  (walk_out_item),
          .in_last  (walk_out_last),
          .in_pen   (walk_out_pen),
          .tile_end (merge_tile_end),
          .next_id  (merge_next_id),
          .item_done(),
          .run_valid(tbk_flt_run_valid),
          .run_ready(flt_tbk_run_ready),
          .run      (tbk_flt_run),
          .pen_valid(tbk_flt_pen_valid),
          .pen_ready(flt_tbk_pen_ready),
          .pen      (tbk_flt_pen)
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // COMMAND STATE
  assign release_done = release_q && walkers_idle && store_idle && !pick_any &&
      (head_valid == {ROWS{1'b0}}) && (pea_tbk_end_valid == {ROWS{1'b0}}) &&
      (pea_tbk_row_busy == {ROWS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_open_q   <= 1'b0;
      release_q      <= 1'b0;
      job_slot_q     <= {HSL_SLOT_W{1'b0}};
      done_align_q   <= 1'b0;
      done_release_q <= 1'b0;
    end else begin
      if (tbk_seq_done_valid && seq_tbk_done_ready) begin
        if (done_align_q) begin
          done_align_q <= 1'b0;
        end else begin
          done_release_q <= 1'b0;
        end
      end

      if (cmd_take) begin
        // ALIGN only arms the walkers for the tile and is answered at once. The
        // end of a tile's alignment is reported by hsl_flt, which also covers
        // a tile without items.
        if (cmd_op == HSL_OP_ALIGN) begin
          align_open_q <= 1'b1;
          done_align_q <= 1'b1;
          job_slot_q   <= seq_xcmd[HSL_XCMD_TCTX_LSB+HSL_TCTX_SLOT_LSB+:HSL_SLOT_W];
        end else if (cmd_op == HSL_OP_RELEASE) begin
          release_q    <= 1'b1;
          align_open_q <= 1'b0;
        end else begin
          // Other operations have no work here and are answered at once.
          done_release_q <= 1'b1;
        end
      end

      if (merge_tile_end && align_open_q && !release_q) begin
        align_open_q <= 1'b0;
      end

      if (release_done) begin
        release_q      <= 1'b0;
        done_release_q <= 1'b1;
      end
    end
  end

endmodule

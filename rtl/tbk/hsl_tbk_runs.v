// Traceback run stack: reverses the runs of one item and merges them across items.
module hsl_tbk_runs (
    clk,
    rst_n,
    push_valid,
    push_op,
    push_len,
    item_valid,
    item_id,
    item_last,
    idle,
    tile_end,
    discard,
    clear,
    run_valid,
    run_ready,
    run
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  // PUSH FROM THE WALKER
  input wire push_valid;
  input wire [HSL_CIGAR_OP_W-1:0] push_op;
  input wire [HSL_ITEM_LEN_W-1:0] push_len;

  // ITEM HANDOVER
  input wire item_valid;
  input wire [15:0] item_id;
  input wire item_last;
  output wire idle;
  output wire tile_end;

  // TILE CONTROL
  input wire discard;
  input wire clear;

  // CIGAR RUNS
  output wire run_valid;
  input wire run_ready;
  output wire [HSL_CRUN_W-1:0] run;

  localparam integer OP_W = HSL_CIGAR_OP_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam integer RUN_LEN_W = HSL_CIGAR_LEN_W;
  localparam integer ENTRY_W = OP_W + LEN_W;
  localparam integer DEPTH = 256;
  localparam integer PTR_W = 9;
  localparam integer QUEUE_W = ENTRY_W + 1;
  localparam integer QUEUE_DEPTH = 2;

  // STATES
  localparam [1:0] ST_FILL = 2'd0;
  localparam [1:0] ST_TOP = 2'd1;
  localparam [1:0] ST_POP = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  reg  [        1:0] state_q;
  reg  [  PTR_W-1:0] depth_q;
  reg                top_valid_q;
  reg  [   OP_W-1:0] top_op_q;
  reg  [  LEN_W-1:0] top_len_q;
  reg  [       15:0] item_id_q;
  reg                item_last_q;
  reg                read_pending_q;
  reg                read_end_q;
  wire               merge_item_done;

  // STACK PUSH
  // The newest run stays in the top register, so a gap built one base per
  // step costs one entry.
  wire               push_take;
  wire               push_merge;
  wire               stack_write;
  wire               stack_read;
  wire [  PTR_W-1:0] read_ptr;
  wire [ENTRY_W-1:0] stack_rdata;

  assign push_take   = push_valid && (push_len != {LEN_W{1'b0}}) && (state_q == ST_FILL);
  assign push_merge  = top_valid_q && (top_op_q == push_op);
  assign stack_write = push_take && top_valid_q && !push_merge;

  // POP QUEUE
  wire               queue_in_valid;
  // Every push into the queue has a place reserved by queue_room.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUEUE_W-1:0] queue_in_data;
  wire               queue_out_valid;
  wire               queue_out_ready;
  wire [QUEUE_W-1:0] queue_out_data;
  wire [        1:0] queue_count;
  wire               queue_room;

  // A read is started only when its word has a place in the queue.
  assign queue_room = ({1'b0, queue_count} + {2'b00, read_pending_q}) < QUEUE_DEPTH[2:0];
  assign read_ptr   = depth_q - 1'b1;
  assign stack_read = (state_q == ST_POP) && (depth_q != {PTR_W{1'b0}}) && queue_room;

  hsl_ram_1p #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_stack (
      .clk  (clk),
      .en   (stack_write || stack_read),
      .we   (stack_write),
      .addr (stack_write ? depth_q[PTR_W-2:0] : read_ptr[PTR_W-2:0]),
      .wdata({top_op_q, top_len_q}),
      .rdata(stack_rdata)
  );

  // The top register goes first; an item with no runs sends a bare end mark.
  assign queue_in_valid = ((state_q == ST_TOP) && queue_room) || read_pending_q;
  assign queue_in_data = read_pending_q ? {read_end_q, stack_rdata} :
      {(depth_q == {PTR_W{1'b0}}), top_op_q, top_valid_q ? top_len_q : {LEN_W{1'b0}}};

  hsl_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_in_valid),
      .in_ready (queue_in_ready),
      .in_data  (queue_in_data),
      .out_valid(queue_out_valid),
      .out_ready(queue_out_ready),
      .out_data (queue_out_data),
      .count    (queue_count)
  );

  // STACK CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_FILL;
      depth_q        <= {PTR_W{1'b0}};
      top_valid_q    <= 1'b0;
      top_op_q       <= {OP_W{1'b0}};
      top_len_q      <= {LEN_W{1'b0}};
      item_id_q      <= 16'd0;
      item_last_q    <= 1'b0;
      read_pending_q <= 1'b0;
      read_end_q     <= 1'b0;
    end else begin
      read_pending_q <= stack_read;
      read_end_q     <= stack_read && (depth_q == {{(PTR_W - 1) {1'b0}}, 1'b1});

      case (state_q)
        ST_FILL: begin
          if (push_take) begin
            if (push_merge) begin
              top_len_q <= top_len_q + push_len;
            end else begin
              top_valid_q <= 1'b1;
              top_op_q    <= push_op;
              top_len_q   <= push_len;
              if (top_valid_q) begin
                depth_q <= depth_q + 1'b1;
              end
            end
          end
          // The walker hands an item over only while the stack takes pushes.
          if (item_valid) begin
            item_id_q   <= item_id;
            item_last_q <= item_last;
            state_q     <= ST_TOP;
          end
        end

        ST_TOP: begin
          if (queue_room) begin
            top_valid_q <= 1'b0;
            state_q     <= (depth_q == {PTR_W{1'b0}}) ? ST_DRAIN : ST_POP;
          end
        end

        ST_POP: begin
          if (stack_read) begin
            depth_q <= read_ptr;
            if (depth_q == {{(PTR_W - 1) {1'b0}}, 1'b1}) begin
              state_q <= ST_DRAIN;
            end
          end
        end

        default: begin
          if (merge_item_done) begin
            state_q <= ST_FILL;
          end
        end
      endcase
    end
  end

  // MERGER
  // Runs of one operation are joined across item boundaries, and the last
  // run of the tile waits until the last item has ended.
  reg                   pend_valid_q;
  reg  [      OP_W-1:0] pend_op_q;
  reg  [ RUN_LEN_W-1:0] pend_len_q;
  reg  [          15:0] pend_item_q;
  reg                   pend_end_q;
  reg                   flush_q;
  reg                   out_valid_q;
  reg  [HSL_CRUN_W-1:0] out_q;

  wire                  out_free;
  wire                  queue_end;
  wire [      OP_W-1:0] queue_op;
  wire [     LEN_W-1:0] queue_len;
  wire                  queue_has_run;
  wire                  queue_same;
  wire                  emit_pend;
  wire                  flush_fire;

  assign out_free = !out_valid_q || run_ready || discard;
  assign {queue_end, queue_op, queue_len} = queue_out_data;
  assign queue_has_run = (queue_len != {LEN_W{1'b0}});
  assign queue_same = pend_valid_q && (pend_op_q == queue_op);
  assign queue_out_ready = out_free && !flush_q;
  assign emit_pend = queue_out_valid && queue_out_ready && queue_has_run && pend_valid_q &&
      !queue_same;
  assign flush_fire = flush_q && out_free;
  assign merge_item_done = (queue_out_valid && queue_out_ready && queue_end && !item_last_q) ||
      flush_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_op_q    <= {OP_W{1'b0}};
      pend_len_q   <= {RUN_LEN_W{1'b0}};
      pend_item_q  <= 16'd0;
      pend_end_q   <= 1'b0;
      flush_q      <= 1'b0;
      out_valid_q  <= 1'b0;
      out_q        <= {HSL_CRUN_W{1'b0}};
    end else if (clear) begin
      pend_valid_q <= 1'b0;
      pend_end_q   <= 1'b0;
      flush_q      <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      if (out_valid_q && (run_ready || discard)) begin
        out_valid_q <= 1'b0;
      end

      if (queue_out_valid && queue_out_ready) begin
        if (queue_has_run) begin
          if (queue_same) begin
            pend_len_q <= pend_len_q + {{(RUN_LEN_W - LEN_W) {1'b0}}, queue_len};
          end else begin
            pend_op_q  <= queue_op;
            pend_len_q <= {{(RUN_LEN_W - LEN_W) {1'b0}}, queue_len};
          end
          pend_valid_q <= 1'b1;
          pend_item_q  <= item_id_q;
          pend_end_q   <= queue_end;
        end else if (queue_end) begin
          pend_end_q <= pend_valid_q;
        end
        if (queue_end && item_last_q) begin
          flush_q <= 1'b1;
        end
      end

      if (emit_pend) begin
        out_valid_q <= 1'b1;
        out_q       <= {1'b0, pend_end_q, pend_item_q, pend_len_q, pend_op_q};
      end

      if (flush_fire) begin
        flush_q      <= 1'b0;
        pend_valid_q <= 1'b0;
        pend_end_q   <= 1'b0;
        out_valid_q  <= pend_valid_q;
        out_q        <= {1'b1, 1'b1, pend_item_q, pend_len_q, pend_op_q};
      end
    end
  end

  assign run_valid = out_valid_q && !discard;
  assign run = out_q;
  assign tile_end = flush_fire;
  assign idle = (state_q == ST_FILL) && !top_valid_q && (depth_q == {PTR_W{1'b0}});

endmodule

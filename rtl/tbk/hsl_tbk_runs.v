// Traceback run stack: reverses the runs of one item and hands them out two at a time.
module hsl_tbk_runs (
    clk,
    rst_n,
    push_valid,
    push_op,
    push_len,
    item_valid,
    item_id,
    item_last,
    item_pen,
    idle,
    discard,
    out_valid,
    out_ready,
    out_runs,
    out_item,
    out_last,
    out_pen
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  localparam integer OP_W = HSL_CIGAR_OP_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam integer RUN_W = OP_W + LEN_W;
  localparam integer STACK_LEN_W = HSL_ITEM_ROW_LEN_W;
  localparam integer STACK_RUN_W = OP_W + STACK_LEN_W;
  localparam integer PAIR_W = 2 * STACK_RUN_W;
  localparam integer DEPTH = 128;  // pairs, for the 255 runs of the longest item
  localparam integer PTR_W = 8;
  localparam integer QUEUE_W = 2 * RUN_W + 1;
  localparam integer QUEUE_DEPTH = 2;

  input wire clk;
  input wire rst_n;

  // PUSH FROM THE WALKER
  input wire push_valid;
  input wire [OP_W-1:0] push_op;
  input wire [LEN_W-1:0] push_len;

  // ITEM HAND-OVER
  input wire item_valid;
  input wire [HSL_ITEM_ID_W-1:0] item_id;
  input wire item_last;
  input wire [HSL_IPEN_W-1:0] item_pen;
  output wire idle;
  input wire discard;

  // RUNS OF THE ITEM, TWO A WORD, END MARK ON THE LAST WORD
  // The first run is in the low half. A second run of length 0 is absent.
  output wire out_valid;
  input wire out_ready;
  output wire [QUEUE_W-1:0] out_runs;
  output wire [HSL_ITEM_ID_W-1:0] out_item;
  output wire out_last;
  output wire [HSL_IPEN_W-1:0] out_pen;

  // STATES
  localparam [1:0] ST_FILL = 2'd0;
  localparam [1:0] ST_TOP = 2'd1;
  localparam [1:0] ST_POP = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  reg  [              1:0] state_q;
  reg  [        PTR_W-1:0] depth_q;
  reg                      top_valid_q;
  reg  [         OP_W-1:0] top_op_q;
  reg  [        LEN_W-1:0] top_len_q;
  reg                      half_valid_q;
  reg  [        RUN_W-1:0] half_q;
  reg  [HSL_ITEM_ID_W-1:0] item_id_q;
  reg                      item_last_q;
  reg  [   HSL_IPEN_W-1:0] item_pen_q;
  reg                      read_pending_q;
  reg                      read_end_q;

  // STACK PUSH
  // The newest run stays in the top register, so a gap built one base per
  // step costs one entry, and the run before it waits in the half register
  // until a second one joins it in a stack word.
  wire                     push_take;
  wire                     push_merge;
  wire                     push_shift;
  wire                     stack_write;
  wire                     stack_read;
  wire [        PTR_W-1:0] read_ptr;
  wire [       PAIR_W-1:0] stack_rdata;
  wire [       PAIR_W-1:0] stack_wdata;
  wire [      2*RUN_W-1:0] stack_pair;

  assign push_take   = push_valid && (push_len != {LEN_W{1'b0}}) && (state_q == ST_FILL);
  assign push_merge  = top_valid_q && (top_op_q == push_op);
  assign push_shift  = push_take && top_valid_q && !push_merge;
  assign stack_write = push_shift && half_valid_q;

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
  wire               queue_end_taken;
  wire [  RUN_W-1:0] top_run;

  // A read is started only when its word has a place in the queue.
  assign queue_room = ({1'b0, queue_count} + {2'b00, read_pending_q}) < QUEUE_DEPTH[2:0];
  assign read_ptr   = depth_q - 1'b1;
  assign stack_read = (state_q == ST_POP) && (depth_q != {PTR_W{1'b0}}) && queue_room;

  // Only a traced item, with sides of at most 2,048 bases, has more than two
  // runs, so a stack word keeps 12 bits of each length. The two runs of an
  // overflowed item stay in the top and half registers at their full length.
  assign stack_wdata = {
    half_q[RUN_W-1:LEN_W], half_q[STACK_LEN_W-1:0], top_op_q, top_len_q[STACK_LEN_W-1:0]
  };
  assign stack_pair = {
    stack_rdata[PAIR_W-1:PAIR_W-OP_W],
    {(LEN_W - STACK_LEN_W) {1'b0}},
    stack_rdata[STACK_RUN_W+:STACK_LEN_W],
    stack_rdata[STACK_RUN_W-1:STACK_LEN_W],
    {(LEN_W - STACK_LEN_W) {1'b0}},
    stack_rdata[STACK_LEN_W-1:0]
  };

  // A stack word holds the older run in its upper half, so popped words come
  // out newest run first. Writes only happen in ST_FILL and reads only in
  // ST_POP, so the state picks the address and the push decode stays off
  // the memory's address.
  hsl_ram_1p #(
      .WIDTH(PAIR_W),
      .DEPTH(DEPTH)
  ) u_stack (
      .clk  (clk),
      .en   (stack_write || stack_read),
      .we   (stack_write),
      .addr ((state_q == ST_FILL) ? depth_q[PTR_W-2:0] : read_ptr[PTR_W-2:0]),
      .wdata(stack_wdata),
      .rdata(stack_rdata)
  );

  // The top and half registers go first, and an item with no runs sends a
  // bare end mark.
  assign top_run = top_valid_q ? {top_op_q, top_len_q} : {RUN_W{1'b0}};
  assign queue_in_valid = ((state_q == ST_TOP) && queue_room) || read_pending_q;
  assign queue_in_data = read_pending_q ? {read_end_q, stack_pair} :
      {(depth_q == {PTR_W{1'b0}}), half_valid_q ? half_q : {RUN_W{1'b0}}, top_run};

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

  assign queue_out_ready = out_ready || discard;
  assign queue_end_taken = queue_out_valid && queue_out_ready && queue_out_data[QUEUE_W-1];

  // STACK CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_FILL;
      depth_q        <= {PTR_W{1'b0}};
      top_valid_q    <= 1'b0;
      top_op_q       <= {OP_W{1'b0}};
      top_len_q      <= {LEN_W{1'b0}};
      half_valid_q   <= 1'b0;
      half_q         <= {RUN_W{1'b0}};
      item_id_q      <= {HSL_ITEM_ID_W{1'b0}};
      item_last_q    <= 1'b0;
      item_pen_q     <= {HSL_IPEN_W{1'b0}};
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
            end
          end
          if (push_shift) begin
            half_valid_q <= !half_valid_q;
            half_q       <= {top_op_q, top_len_q};
            if (half_valid_q) begin
              depth_q <= depth_q + 1'b1;
            end
          end
          // The walker hands an item over only while the stack takes pushes.
          if (item_valid) begin
            item_id_q   <= item_id;
            item_last_q <= item_last;
            item_pen_q  <= item_pen;
            state_q     <= ST_TOP;
          end
        end

        ST_TOP: begin
          if (queue_room) begin
            top_valid_q  <= 1'b0;
            half_valid_q <= 1'b0;
            state_q      <= (depth_q == {PTR_W{1'b0}}) ? ST_DRAIN : ST_POP;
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
          if (queue_end_taken) begin
            state_q <= ST_FILL;
          end
        end
      endcase
    end
  end

  assign out_valid = queue_out_valid && !discard;
  assign out_runs = queue_out_data;
  assign out_item = item_id_q;
  assign out_last = item_last_q;
  assign out_pen = item_pen_q;
  assign idle = (state_q == ST_FILL) && !top_valid_q && !half_valid_q && (depth_q == {PTR_W{1'b0}});

endmodule

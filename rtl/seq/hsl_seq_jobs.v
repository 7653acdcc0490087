// Job order, tile descriptor fetch, descriptor queue and job results of the tile sequencer.
module hsl_seq_jobs (
    clk,
    rst_n,
    cmd_job_ctx,
    cmd_seq_job_valid,
    seq_cmd_job_ready,
    cmd_seq_job_slot,
    cmd_seq_abort,
    seq_dma_td_req_valid,
    dma_seq_td_req_ready,
    seq_dma_td_req,
    dma_seq_td_valid,
    seq_dma_td_ready,
    dma_rd_data,
    dma_rd_resp,
    dma_rd_last,
    td_valid,
    td_ready,
    td_slot,
    td_index,
    td_desc,
    td_resp,
    order_slots,
    order_count,
    job_kill,
    job_split_change,
    pf_fail_valid,
    pf_fail_slot,
    pf_fail_resp,
    pf_fail_format,
    pf_busy,
    load_drop_valid,
    load_drop_slot,
    exec_drop_valid,
    exec_drop_slot,
    local_tile_valid,
    local_tile_ready,
    local_tile,
    flt_seq_tile_valid,
    seq_flt_tile_ready,
    flt_seq_tile,
    seq_cmd_tile_valid,
    cmd_seq_tile_ready,
    seq_cmd_tile,
    seq_prf_tile_done,
    seq_cmd_job_valid,
    cmd_seq_job_done_ready,
    seq_cmd_job
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  // JOBS FROM THE COMMAND UNIT
  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;
  input wire cmd_seq_job_valid;
  output wire seq_cmd_job_ready;
  input wire [HSL_SLOT_W-1:0] cmd_seq_job_slot;
  input wire [HSL_NUM_SLOTS-1:0] cmd_seq_abort;

  // TILE DESCRIPTOR READS
  output wire seq_dma_td_req_valid;
  input wire dma_seq_td_req_ready;
  output wire [HSL_DREQ_W-1:0] seq_dma_td_req;
  input wire dma_seq_td_valid;
  output wire seq_dma_td_ready;
  input wire [HSL_DATA_W-1:0] dma_rd_data;
  input wire [HSL_AXI_RESP_W-1:0] dma_rd_resp;
  input wire dma_rd_last;

  // DESCRIPTOR QUEUE
  output wire td_valid;
  input wire td_ready;
  output wire [HSL_SLOT_W-1:0] td_slot;
  output wire [HSL_TILE_IDX_W-1:0] td_index;
  output wire [HSL_DATA_W-1:0] td_desc;
  output wire [HSL_AXI_RESP_W-1:0] td_resp;

  // JOB STATE
  output wire [HSL_NUM_SLOTS*HSL_SLOT_W-1:0] order_slots;  // oldest first
  output wire [HSL_SLOT_W-1:0] order_count;
  output wire [HSL_NUM_SLOTS-1:0] job_kill;
  output wire [HSL_NUM_SLOTS-1:0] job_split_change;
  input wire pf_fail_valid;
  input wire [HSL_SLOT_W-1:0] pf_fail_slot;
  input wire [HSL_AXI_RESP_W-1:0] pf_fail_resp;
  input wire pf_fail_format;
  input wire [HSL_NUM_SLOTS-1:0] pf_busy;

  // TILES LEAVING WITHOUT A RESULT
  input wire load_drop_valid;
  input wire [HSL_SLOT_W-1:0] load_drop_slot;
  input wire exec_drop_valid;
  input wire [HSL_SLOT_W-1:0] exec_drop_slot;

  // TILE RESULTS
  input wire local_tile_valid;
  output wire local_tile_ready;
  input wire [HSL_TRES_W-1:0] local_tile;
  input wire flt_seq_tile_valid;
  output wire seq_flt_tile_ready;
  input wire [HSL_TRES_W-1:0] flt_seq_tile;
  output wire seq_cmd_tile_valid;
  input wire cmd_seq_tile_ready;
  output wire [HSL_TRES_W-1:0] seq_cmd_tile;
  output wire seq_prf_tile_done;

  // JOB RESULTS
  output wire seq_cmd_job_valid;
  input wire cmd_seq_job_done_ready;
  output wire [HSL_JRES_W-1:0] seq_cmd_job;

  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_COUNT_W = 4;
  localparam integer LIVE_W = 5;
  localparam integer REQ_FIFO_W = HSL_SLOT_W + HSL_TILE_IDX_W;
  localparam integer QUEUE_W = HSL_SLOT_W + HSL_TILE_IDX_W + HSL_TD_W + 2;
  localparam integer SPLIT_W = 4 * HSL_JD_BANKS_W;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_COUNT_W-1:0];
  localparam integer SLOT_SPACE = 1 << HSL_SLOT_W;
  localparam integer SLOT_PAD = SLOT_SPACE - HSL_NUM_SLOTS;

  genvar s;

  // PADDED JOB CONTEXTS
  // Reads indexed by a slot go through copies padded to four entries, so the
  // unused slot code reads zero instead of past the end of the array.
  wire [SLOT_SPACE*HSL_JCTX_W-1:0] job_ctx_pad;

  assign job_ctx_pad = {{(SLOT_PAD * HSL_JCTX_W) {1'b0}}, cmd_job_ctx};

  // JOB ORDER
  reg  [   HSL_SLOT_W-1:0] order_q            [0:HSL_NUM_SLOTS-1];
  reg  [              1:0] order_count_q;
  reg  [      SPLIT_W-1:0] last_split_q;
  reg                      last_split_valid_q;
  reg  [HSL_NUM_SLOTS-1:0] split_change_q;

  wire                     job_accept;
  wire                     job_pop;
  wire [      SPLIT_W-1:0] new_split;

  assign seq_cmd_job_ready = (order_count_q != 2'd3);
  assign job_accept = cmd_seq_job_valid && seq_cmd_job_ready;
  assign new_split = job_ctx_pad[cmd_seq_job_slot*HSL_JCTX_W+HSL_JD_ANCHOR_BANKS_LSB+:SPLIT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q[0]         <= {HSL_SLOT_W{1'b0}};
      order_q[1]         <= {HSL_SLOT_W{1'b0}};
      order_q[2]         <= {HSL_SLOT_W{1'b0}};
      order_count_q      <= 2'd0;
      last_split_q       <= {SPLIT_W{1'b0}};
      last_split_valid_q <= 1'b0;
      split_change_q     <= {HSL_NUM_SLOTS{1'b0}};
    end else begin
      if (job_pop) begin
        order_q[0] <= order_q[1];
        order_q[1] <= order_q[2];
      end

      if (job_accept) begin
        if (job_pop) begin
          order_q[order_count_q-2'd1] <= cmd_seq_job_slot;
        end else begin
          order_q[order_count_q] <= cmd_seq_job_slot;
        end
        split_change_q[cmd_seq_job_slot] <= last_split_valid_q && (last_split_q != new_split);
        last_split_q <= new_split;
        last_split_valid_q <= 1'b1;
      end

      if (job_accept && !job_pop) begin
        order_count_q <= order_count_q + 2'd1;
      end else if (job_pop && !job_accept) begin
        order_count_q <= order_count_q - 2'd1;
      end
    end
  end

  assign order_slots = {order_q[2], order_q[1], order_q[0]};
  assign order_count = order_count_q;
  assign job_split_change = split_change_q;

  // JOB MEMBERSHIP
  wire [HSL_NUM_SLOTS-1:0] job_held;

  generate
    for (s = 0; s < HSL_NUM_SLOTS; s = s + 1) begin : g_held
      assign job_held[s] = ((order_count_q > 2'd0) && (order_q[0] == s)) ||
          ((order_count_q > 2'd1) && (order_q[1] == s)) ||
          ((order_count_q > 2'd2) && (order_q[2] == s));
    end
  endgenerate

  // FAILURE AND ABORT
  reg [HSL_NUM_SLOTS-1:0] failed_q;
  reg [              1:0] fail_resp_q   [0:HSL_NUM_SLOTS-1];
  reg [HSL_NUM_SLOTS-1:0] fail_format_q;

  assign job_kill = (cmd_seq_abort & job_held) | failed_q;

  wire [SLOT_SPACE-1:0] kill_pad;

  assign kill_pad = {{SLOT_PAD{1'b0}}, job_kill};

  // Only one request is kept on the port so that a held request never needs
  // to shrink when the queue drains.
  reg                       td_req_valid_q;
  reg  [    HSL_DREQ_W-1:0] td_req_q;
  reg  [    REQ_FIFO_W-1:0] td_req_meta_q;


  // FETCH STATE
  reg  [ HSL_NUM_SLOTS-1:0] fetch_done_q;
  reg                       fetch_active_q;
  reg  [    HSL_SLOT_W-1:0] fetch_slot_q;
  reg  [HSL_TILE_IDX_W-1:0] fetch_left_q;
  reg  [HSL_TILE_IDX_W-1:0] fetch_index_q;
  reg  [    HSL_ADDR_W-1:0] fetch_addr_q;
  reg  [               3:0] beats_out_q;

  wire                      pick_valid;
  wire [    HSL_SLOT_W-1:0] pick_slot;
  // Read by the jobs checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [               4:0] reserved_q;  // queue entries plus beats requested
  reg  [               3:0] queue_free_q;
  wire [               4:0] reserved_keep;
  wire [               4:0] reserved_more;
  wire [               3:0] free_keep;
  wire [               3:0] free_more;
  wire                      queue_pop;
  wire [               3:0] request_tiles;
  wire                      request_fire;
  wire                      req_fifo_in_ready;
  wire                      beat_fire;
  wire                      fetch_stop;
  wire                      issue_request;
  wire [    SLOT_SPACE-1:0] fetch_done_pad;

  assign fetch_done_pad = {{SLOT_PAD{1'b0}}, fetch_done_q};
  assign pick_valid = ((order_count_q > 2'd0) && !fetch_done_pad[order_q[0]]) ||
      ((order_count_q > 2'd1) && !fetch_done_pad[order_q[1]]) ||
      ((order_count_q > 2'd2) && !fetch_done_pad[order_q[2]]);
  assign pick_slot = ((order_count_q > 2'd0) && !fetch_done_pad[order_q[0]]) ? order_q[0] :
      ((order_count_q > 2'd1) && !fetch_done_pad[order_q[1]]) ? order_q[1] : order_q[2];

  // The free room of the descriptor queue is kept in a register, so that the
  // request size does not wait for the queue count. A beat that enters the
  // queue leaves the requested beats at the same time, so only requests and
  // pops change the reservation.
  assign queue_pop = td_valid && td_ready;
  // The counts with and without a request are both formed, and the request
  // picks one at the end, because an abort reaches the request late.
  assign reserved_keep = reserved_q - {4'd0, queue_pop};
  assign reserved_more = reserved_keep + {1'b0, request_tiles};
  assign free_keep = (reserved_keep >= {1'b0, QUEUE_FULL}) ? 4'd0 : (QUEUE_FULL - reserved_keep[3:0]);
  assign free_more = (reserved_more >= {1'b0, QUEUE_FULL}) ? 4'd0 : (QUEUE_FULL - reserved_more[3:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q   <= 5'd0;
      queue_free_q <= QUEUE_FULL;
    end else begin
      reserved_q   <= issue_request ? reserved_more : reserved_keep;
      queue_free_q <= issue_request ? free_more : free_keep;
    end
  end

  assign request_tiles = (fetch_left_q < {{(HSL_TILE_IDX_W - 4) {1'b0}}, queue_free_q}) ?
      fetch_left_q[3:0] : queue_free_q;
  assign fetch_stop = fetch_active_q && (kill_pad[fetch_slot_q] || (fetch_left_q == 0));
  assign issue_request = fetch_active_q && !td_req_valid_q && !kill_pad[fetch_slot_q] &&
      (fetch_left_q != 0) && (queue_free_q != 4'd0) && req_fifo_in_ready;

  assign request_fire = seq_dma_td_req_valid && dma_seq_td_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_done_q   <= {HSL_NUM_SLOTS{1'b0}};
      fetch_active_q <= 1'b0;
      fetch_slot_q   <= {HSL_SLOT_W{1'b0}};
      fetch_left_q   <= {HSL_TILE_IDX_W{1'b0}};
      fetch_index_q  <= {HSL_TILE_IDX_W{1'b0}};
      fetch_addr_q   <= {HSL_ADDR_W{1'b0}};
      td_req_valid_q <= 1'b0;
      td_req_q       <= {HSL_DREQ_W{1'b0}};
      td_req_meta_q  <= {REQ_FIFO_W{1'b0}};
      beats_out_q    <= 4'd0;
    end else begin
      if (job_accept) begin
        fetch_done_q[cmd_seq_job_slot] <= 1'b0;
      end

      // pick the oldest job still fetching
      if (!fetch_active_q && pick_valid) begin
        fetch_active_q <= 1'b1;
        fetch_slot_q   <= pick_slot;
        fetch_left_q   <= job_ctx_pad[pick_slot*HSL_JCTX_W+HSL_JD_TILE_COUNT_LSB+:HSL_TILE_IDX_W];
        fetch_index_q  <= {HSL_TILE_IDX_W{1'b0}};
        fetch_addr_q   <= job_ctx_pad[pick_slot*HSL_JCTX_W+HSL_JD_TILE_TABLE_LSB+:HSL_ADDR_W];
      end else if (fetch_stop && !td_req_valid_q) begin
        fetch_active_q <= 1'b0;
        fetch_done_q[fetch_slot_q] <= 1'b1;
      end else if (issue_request) begin
        td_req_valid_q <= 1'b1;
        td_req_q <= {
          {HSL_GLB_ADDR_W{1'b0}},
          {HSL_DREQ_TAG_W{1'b0}},
          fetch_slot_q,
          HSL_CLASS_TILE_DESC,
          {{(HSL_DREQ_BYTES_W - 9) {1'b0}}, request_tiles, 5'd0},
          fetch_addr_q
        };
        td_req_meta_q <= {fetch_slot_q, fetch_index_q};
        fetch_left_q <= fetch_left_q - {{(HSL_TILE_IDX_W - 4) {1'b0}}, request_tiles};
        fetch_index_q <= fetch_index_q + {{(HSL_TILE_IDX_W - 4) {1'b0}}, request_tiles};
        fetch_addr_q <= fetch_addr_q + {{(HSL_ADDR_W - 9) {1'b0}}, request_tiles, 5'd0};
      end

      if (request_fire) begin
        td_req_valid_q <= 1'b0;
      end

      // beats reserved in the queue
      beats_out_q <= beats_out_q + (issue_request ? request_tiles : 4'd0) - {3'd0, beat_fire};
    end
  end

  assign seq_dma_td_req_valid = td_req_valid_q;
  assign seq_dma_td_req = td_req_q;

  // OUTSTANDING REQUESTS
  wire                      req_fifo_out_valid;
  wire [    REQ_FIFO_W-1:0] req_fifo_out;
  reg  [HSL_TILE_IDX_W-1:0] beat_index_q;
  wire                      queue_in_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  hsl_fifo #(
      .WIDTH(REQ_FIFO_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_fire),
      .in_ready (req_fifo_in_ready),
      .in_data  (td_req_meta_q),
      .out_valid(req_fifo_out_valid),
      .out_ready(beat_fire && dma_rd_last),
      .out_data (req_fifo_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign beat_fire = dma_seq_td_valid && seq_dma_td_ready;
  assign seq_dma_td_ready = queue_in_ready && req_fifo_out_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= {HSL_TILE_IDX_W{1'b0}};
    end else if (beat_fire) begin
      beat_index_q <= dma_rd_last ? {HSL_TILE_IDX_W{1'b0}} : beat_index_q + 1'b1;
    end
  end

  // DESCRIPTOR QUEUE
  wire [QUEUE_W-1:0] queue_in;
  wire [QUEUE_W-1:0] queue_out;

  assign queue_in = {
    dma_rd_resp,
    dma_rd_data,
    req_fifo_out[HSL_TILE_IDX_W-1:0] + beat_index_q,
    req_fifo_out[REQ_FIFO_W-1:HSL_TILE_IDX_W]
  };

  hsl_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_td_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_fire),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(td_valid),
      .out_ready(td_ready),
      .out_data (queue_out),
      .count    (queue_count)
  );

  assign td_slot  = queue_out[HSL_SLOT_W-1:0];
  assign td_index = queue_out[HSL_SLOT_W+:HSL_TILE_IDX_W];
  assign td_desc  = queue_out[HSL_SLOT_W+HSL_TILE_IDX_W+:HSL_TD_W];
  assign td_resp  = queue_out[QUEUE_W-1-:2];

  // TILE RESULTS
  // Results written by hsl_flt go first, a local result waits behind them.
  wire                  tile_fire;
  wire                  pick_flt;
  wire [HSL_TRES_W-1:0] tile_pick;
  wire [HSL_SLOT_W-1:0] tile_slot;
  wire                  tile_failed;

  assign pick_flt = flt_seq_tile_valid;
  assign tile_pick = pick_flt ? flt_seq_tile : local_tile;
  assign seq_cmd_tile_valid = flt_seq_tile_valid || local_tile_valid;
  assign seq_cmd_tile = tile_pick;
  assign seq_flt_tile_ready = cmd_seq_tile_ready;
  assign local_tile_ready = cmd_seq_tile_ready && !flt_seq_tile_valid;
  assign tile_fire = seq_cmd_tile_valid && cmd_seq_tile_ready;
  assign tile_slot = tile_pick[HSL_TRES_SLOT_LSB+:HSL_SLOT_W];
  assign tile_failed = tile_pick[HSL_TRES_STATUS_LSB+:HSL_STATUS_W] != HSL_REC_OK;
  assign seq_prf_tile_done = tile_fire;

  // LIVE TILES PER JOB
  // A job's tiles are counted from the descriptor request until the tile
  // leaves with a result or is dropped. The tiles of a request are added a
  // cycle after it is decided, which keeps the abort off the count adders.
  // The job cannot be done before then, because its fetch ends only after
  // the request has left, and no tile of the request can leave earlier.
  reg [       LIVE_W-1:0] live_q        [0:HSL_NUM_SLOTS-1];
  reg [HSL_NUM_SLOTS-1:0] tile_err_q;
  reg [    HSL_ERR_W-1:0] tile_code_q   [0:HSL_NUM_SLOTS-1];
  reg [  HSL_CLASS_W-1:0] tile_class_q  [0:HSL_NUM_SLOTS-1];
  reg                     added_q;
  reg [              3:0] added_tiles_q;
  reg [   HSL_SLOT_W-1:0] added_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_q       <= 1'b0;
      added_tiles_q <= 4'd0;
      added_slot_q  <= {HSL_SLOT_W{1'b0}};
    end else begin
      added_q       <= issue_request;
      added_tiles_q <= request_tiles;
      added_slot_q  <= fetch_slot_q;
    end
  end


  generate
    for (s = 0; s < HSL_NUM_SLOTS; s = s + 1) begin : g_live
      wire [1:0] leave_count;
      wire       add_here;

      assign leave_count = {1'b0, load_drop_valid && (load_drop_slot == s)} +
          {1'b0, exec_drop_valid && (exec_drop_slot == s)} +
          {1'b0, tile_fire && (tile_slot == s)};
      assign add_here = added_q && (added_slot_q == s);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q[s]        <= {LIVE_W{1'b0}};
          tile_err_q[s]    <= 1'b0;
          tile_code_q[s]   <= HSL_ERR_NONE;
          tile_class_q[s]  <= HSL_CLASS_NONE;
          failed_q[s]      <= 1'b0;
          fail_resp_q[s]   <= 2'd0;
          fail_format_q[s] <= 1'b0;
        end else begin
          live_q[s] <= live_q[s] + (add_here ? {1'b0, added_tiles_q} : {LIVE_W{1'b0}}) -
              {3'd0, leave_count};

          if (job_accept && (cmd_seq_job_slot == s)) begin
            tile_err_q[s] <= 1'b0;
            failed_q[s]   <= 1'b0;
          end else begin
            if (tile_fire && (tile_slot == s) && tile_failed && !tile_err_q[s]) begin
              tile_err_q[s]   <= 1'b1;
              tile_code_q[s]  <= tile_pick[HSL_TRES_ERR_CODE_LSB+:HSL_ERR_W];
              tile_class_q[s] <= tile_pick[HSL_TRES_ERR_CLASS_LSB+:HSL_CLASS_W];
            end
            if (pf_fail_valid && (pf_fail_slot == s)) begin
              failed_q[s]      <= 1'b1;
              fail_resp_q[s]   <= pf_fail_resp;
              fail_format_q[s] <= pf_fail_format;
            end
          end
        end
      end
    end
  endgenerate

  // PADDED JOB STATE
  wire [     SLOT_SPACE*LIVE_W-1:0] live_pad;
  wire [          SLOT_SPACE*2-1:0] fail_resp_pad;
  wire [  SLOT_SPACE*HSL_ERR_W-1:0] tile_code_pad;
  wire [SLOT_SPACE*HSL_CLASS_W-1:0] tile_class_pad;
  wire [            SLOT_SPACE-1:0] pf_busy_pad;
  wire [            SLOT_SPACE-1:0] abort_pad;
  wire [            SLOT_SPACE-1:0] failed_pad;
  wire [            SLOT_SPACE-1:0] fail_format_pad;
  wire [            SLOT_SPACE-1:0] tile_err_pad;

  generate
    for (s = 0; s < SLOT_SPACE; s = s + 1) begin : g_pad
      if (s < HSL_NUM_SLOTS) begin : g_slot
        assign live_pad[s*LIVE_W+:LIVE_W] = live_q[s];
        assign fail_resp_pad[s*2+:2] = fail_resp_q[s];
        assign tile_code_pad[s*HSL_ERR_W+:HSL_ERR_W] = tile_code_q[s];
        assign tile_class_pad[s*HSL_CLASS_W+:HSL_CLASS_W] = tile_class_q[s];
        assign pf_busy_pad[s] = pf_busy[s];
        assign abort_pad[s] = cmd_seq_abort[s];
        assign failed_pad[s] = failed_q[s];
        assign fail_format_pad[s] = fail_format_q[s];
        assign tile_err_pad[s] = tile_err_q[s];
      end else begin : g_none
        assign live_pad[s*LIVE_W+:LIVE_W] = {LIVE_W{1'b0}};
        assign fail_resp_pad[s*2+:2] = 2'd0;
        assign tile_code_pad[s*HSL_ERR_W+:HSL_ERR_W] = HSL_ERR_NONE;
        assign tile_class_pad[s*HSL_CLASS_W+:HSL_CLASS_W] = HSL_CLASS_NONE;
        assign pf_busy_pad[s] = 1'b0;
        assign abort_pad[s] = 1'b0;
        assign failed_pad[s] = 1'b0;
        assign fail_format_pad[s] = 1'b0;
        assign tile_err_pad[s] = 1'b0;
      end
    end
  endgenerate

  // JOB RESULT
  wire [  HSL_SLOT_W-1:0] head_slot;
  wire                    head_done;
  reg  [HSL_STATUS_W-1:0] job_status;
  reg  [   HSL_ERR_W-1:0] job_code;
  reg  [ HSL_CLASS_W-1:0] job_class;

  assign head_slot = order_q[0];
  assign head_done = (order_count_q != 2'd0) && fetch_done_pad[head_slot] &&
      (live_pad[head_slot*LIVE_W+:LIVE_W] == {LIVE_W{1'b0}}) &&
      !pf_busy_pad[head_slot];

  always @(*) begin
    if (abort_pad[head_slot]) begin
      job_status = HSL_JOB_ABORTED;
      job_code   = HSL_ERR_ABORTED;
      job_class  = HSL_CLASS_NONE;
    end else if (failed_pad[head_slot] && fail_format_pad[head_slot]) begin
      job_status = HSL_JOB_BAD_DESC;
      job_code   = HSL_ERR_BIN_FORMAT;
      job_class  = HSL_CLASS_TOPOLOGY;
    end else if (failed_pad[head_slot]) begin
      job_status = HSL_JOB_BUS_ERROR;
      job_code   = (fail_resp_pad[head_slot*2+:2] == HSL_RESP_DECERR) ? HSL_ERR_RD_DECERR :
          HSL_ERR_RD_SLVERR;
      job_class = HSL_CLASS_TOPOLOGY;
    end else if (tile_err_pad[head_slot]) begin
      job_status = HSL_JOB_TILE_ERRORS;
      job_code   = tile_code_pad[head_slot*HSL_ERR_W+:HSL_ERR_W];
      job_class  = tile_class_pad[head_slot*HSL_CLASS_W+:HSL_CLASS_W];
    end else begin
      job_status = HSL_JOB_OK;
      job_code   = HSL_ERR_NONE;
      job_class  = HSL_CLASS_NONE;
    end
  end

  assign seq_cmd_job_valid = head_done;
  assign seq_cmd_job = {job_class, job_code, job_status, head_slot};
  assign job_pop = seq_cmd_job_valid && cmd_seq_job_done_ready;

endmodule

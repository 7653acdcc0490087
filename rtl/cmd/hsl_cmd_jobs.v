// Job slots, hand-over to the sequencer, abort, result accounting and completion writes.
module hsl_cmd_jobs (
    clk,
    rst_n,
    land_valid,
    land_desc,
    land_index,
    land_bad,
    land_err_code,
    slot_free,
    slot_alloc,
    abort_valid,
    abort_index,
    abort_write,
    abort_write_index,
    abort_pending,
    abort_pending_index,
    cq_base,
    cq_mask,
    cq_head,
    cq_tail,
    cq_full,
    completion_event,
    fatal_event,
    jobs_busy,
    wr_req_valid,
    wr_req_ready,
    wr_req,
    wr_data,
    wr_done_valid,
    wr_done_ready,
    wr_done,
    cmd_job_ctx,
    cmd_job_live,
    cmd_seq_job_valid,
    seq_cmd_job_ready,
    cmd_seq_job_slot,
    cmd_seq_abort,
    read_kill,
    seq_cmd_tile_valid,
    cmd_seq_tile_ready,
    seq_cmd_tile,
    seq_cmd_job_valid,
    cmd_seq_job_done_ready,
    seq_cmd_job,
    prf_job_done,
    prf_cq_full
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire land_valid;
  input wire [HSL_JD_W-1:0] land_desc;
  input wire [HSL_RING_IDX_W-1:0] land_index;
  input wire land_bad;
  input wire [HSL_ERR_W-1:0] land_err_code;
  output wire slot_free;
  output wire [HSL_SLOT_W-1:0] slot_alloc;
  input wire abort_valid;
  input wire [HSL_RING_IDX_W-1:0] abort_index;
  input wire abort_write;
  input wire [HSL_RING_IDX_W-1:0] abort_write_index;
  output wire abort_pending;
  output wire [HSL_RING_IDX_W-1:0] abort_pending_index;
  input wire [HSL_ADDR_W-1:HSL_CQ_ENTRY_SHIFT] cq_base;
  input wire [HSL_RING_IDX_W-1:0] cq_mask;
  input wire [HSL_RING_IDX_W-1:0] cq_head;
  output wire [HSL_RING_IDX_W-1:0] cq_tail;
  output wire cq_full;
  output wire completion_event;
  output wire fatal_event;
  output wire jobs_busy;
  output wire wr_req_valid;
  input wire wr_req_ready;
  output wire [HSL_DREQ_W-1:0] wr_req;
  output wire [HSL_DATA_W-1:0] wr_data;
  input wire wr_done_valid;
  output wire wr_done_ready;
  // Only the response is read, because one completion write is in flight at a time.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_DDONE_W-1:0] wr_done;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;
  output wire [HSL_NUM_SLOTS-1:0] cmd_job_live;
  output wire cmd_seq_job_valid;
  input wire seq_cmd_job_ready;
  output wire [HSL_SLOT_W-1:0] cmd_seq_job_slot;
  output wire [HSL_NUM_SLOTS-1:0] cmd_seq_abort;
  output wire [HSL_NUM_SLOTS-1:0] read_kill;
  input wire seq_cmd_tile_valid;
  output wire cmd_seq_tile_ready;
  input wire [HSL_TRES_W-1:0] seq_cmd_tile;
  input wire seq_cmd_job_valid;
  output wire cmd_seq_job_done_ready;
  input wire [HSL_JRES_W-1:0] seq_cmd_job;
  output wire prf_job_done;
  output wire prf_cq_full;

  localparam integer SLOTS = HSL_NUM_SLOTS;
  localparam integer SLOT_W = HSL_SLOT_W;
  localparam integer PICK = 1 << SLOT_W;
  localparam integer IDX_W = HSL_RING_IDX_W;
  localparam integer CTX_W = HSL_JCTX_W;
  localparam integer CNT_W = 32;
  localparam integer ST_W = HSL_STATUS_W;
  localparam integer ERR_W = HSL_ERR_W;
  localparam integer CLS_W = HSL_CLASS_W;
  localparam integer TILE_W = HSL_TILE_IDX_W;
  localparam integer ENTRY_SHIFT = HSL_CQ_ENTRY_SHIFT;
  localparam integer LO_W = 32 - ENTRY_SHIFT + 1;
  localparam [IDX_W-1:0] IDX_ONE = 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam integer SLOT_LAST_ID = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_ID[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam integer ENTRY_BYTE_COUNT = HSL_CE_W / 8;
  localparam [HSL_DREQ_BYTES_W-1:0] ENTRY_BYTES = ENTRY_BYTE_COUNT[HSL_DREQ_BYTES_W-1:0];
  localparam [HSL_DREQ_TAG_W-1:0] WRITE_TAG = 0;
  localparam [HSL_GLB_ADDR_W-1:0] NO_GLB = 0;

  // Completion writer states
  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_ADDR = 3'd1;
  localparam [2:0] C_REQ = 3'd2;
  localparam [2:0] C_WAIT = 3'd3;
  localparam [2:0] C_HALT = 3'd4;

  function automatic [SLOT_W-1:0] next_slot;
    input [SLOT_W-1:0] slot;
    begin
      next_slot = (slot == SLOT_LAST) ? {SLOT_W{1'b0}} : slot + SLOT_ONE;
    end
  endfunction

  // RING POINTERS
  reg  [           SLOT_W-1:0] alloc_ptr_q;
  reg  [           SLOT_W-1:0] hand_ptr_q;
  reg  [           SLOT_W-1:0] comp_ptr_q;
  reg                          hand_valid_q;
  reg                          results_ready_q;

  // SLOT VIEW
  // Padded to a power of two with empty slots, so a slot pointer never
  // selects past the end.
  wire [             PICK-1:0] live;
  wire [             PICK-1:0] passed;
  wire [             PICK-1:0] local_done;
  wire [             PICK-1:0] job_done;
  wire [             PICK-1:0] issued;
  wire [            SLOTS-1:0] abort_hold;
  wire [             PICK-1:0] index_match;
  wire [       PICK*IDX_W-1:0] slot_index;
  wire [        PICK*ST_W-1:0] slot_status;
  wire [       PICK*ERR_W-1:0] slot_err_code;
  wire [       PICK*CLS_W-1:0] slot_err_class;
  wire [       PICK*CNT_W-1:0] slot_tiles_done;
  wire [       PICK*CNT_W-1:0] slot_tiles_failed;
  wire [       PICK*CNT_W-1:0] slot_first_failed;
  wire [       PICK*ERR_W-1:0] slot_tile_code;
  wire [       PICK*CLS_W-1:0] slot_tile_class;
  wire [       PICK*CNT_W-1:0] slot_bytes;
  wire [PICK*HSL_JD_TAG_W-1:0] slot_tag;

  // RESULT INPUT REGISTERS
  reg                          tile_valid_q;
  reg  [       HSL_TRES_W-1:0] tile_q;
  reg                          job_valid_q;
  reg  [       HSL_JRES_W-1:0] job_q;

  wire                         tile_fire;
  wire                         job_fire;
  wire [           SLOT_W-1:0] job_fire_slot;

  assign tile_fire     = seq_cmd_tile_valid && results_ready_q;
  assign job_fire      = seq_cmd_job_valid && results_ready_q;
  assign job_fire_slot = seq_cmd_job[HSL_JRES_SLOT_LSB+:SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_ready_q <= 1'b0;
      tile_valid_q    <= 1'b0;
      job_valid_q     <= 1'b0;
    end else begin
      results_ready_q <= 1'b1;
      tile_valid_q    <= tile_fire;
      job_valid_q     <= job_fire;
    end
  end

  always @(posedge clk) begin
    if (tile_fire) begin
      tile_q <= seq_cmd_tile;
    end
    if (job_fire) begin
      job_q <= seq_cmd_job;
    end
  end

  wire [SLOT_W-1:0] tile_slot;
  wire [TILE_W-1:0] tile_index;
  wire [  ST_W-1:0] tile_status;
  wire [ ERR_W-1:0] tile_err_code;
  wire [ CLS_W-1:0] tile_err_class;
  wire [ CNT_W-1:0] tile_bytes;
  wire              tile_failed;
  wire [SLOT_W-1:0] job_slot;
  wire [  ST_W-1:0] job_status;
  wire [ ERR_W-1:0] job_err_code;
  wire [ CLS_W-1:0] job_err_class;

  assign tile_slot      = tile_q[HSL_TRES_SLOT_LSB+:SLOT_W];
  assign tile_index     = tile_q[HSL_TRES_INDEX_LSB+:TILE_W];
  assign tile_status    = tile_q[HSL_TRES_STATUS_LSB+:ST_W];
  assign tile_err_code  = tile_q[HSL_TRES_ERR_CODE_LSB+:ERR_W];
  assign tile_err_class = tile_q[HSL_TRES_ERR_CLASS_LSB+:CLS_W];
  assign tile_bytes     = tile_q[HSL_TRES_BYTES_LSB+:CNT_W];
  assign tile_failed    = (tile_status != HSL_REC_OK);
  assign job_slot       = job_q[HSL_JRES_SLOT_LSB+:SLOT_W];
  assign job_status     = job_q[HSL_JRES_STATUS_LSB+:ST_W];
  assign job_err_code   = job_q[HSL_JRES_ERR_CODE_LSB+:ERR_W];
  assign job_err_class  = job_q[HSL_JRES_ERR_CLASS_LSB+:CLS_W];

  // ABORT DECISION
  // A new ABORT is held pending only when no held job and no landing entry
  // carries its index, and then it replaces any older pending index.
  reg              pending_q;
  reg  [IDX_W-1:0] pending_index_q;

  wire             abort_hits_slot;
  wire             abort_hits_land;
  wire             abort_goes_pending;
  wire             land_aborted;

  assign abort_hits_slot = |(live & index_match);
  assign abort_hits_land = land_valid && (land_index == abort_index);
  assign abort_goes_pending = abort_valid && !abort_hits_slot && !abort_hits_land;
  assign land_aborted = (abort_valid && abort_hits_land) ||
      (pending_q && (pending_index_q == land_index));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= 1'b0;
      pending_index_q <= {IDX_W{1'b0}};
    end else if (abort_goes_pending) begin
      pending_q       <= 1'b1;
      pending_index_q <= abort_index;
    end else if (land_valid && pending_q && (pending_index_q == land_index)) begin
      pending_q <= 1'b0;
    end
  end

  // COMPLETION WRITER STATE
  reg  [         2:0] comp_state_q;
  reg  [   IDX_W-1:0] tail_q;
  reg                 phase_q;
  reg  [    LO_W-1:0] addr_lo_q;
  reg  [        39:0] req_addr_q;
  reg  [HSL_CE_W-1:0] entry_q;

  wire                comp_ready;
  wire                comp_start;
  wire                comp_done;
  wire                comp_ok;
  wire [   IDX_W-1:0] tail_next;
  wire                ring_full;

  assign tail_next = (tail_q + IDX_ONE) & cq_mask;
  assign ring_full = (tail_next == cq_head);
  assign comp_ready = live[comp_ptr_q] && passed[comp_ptr_q] && (local_done[comp_ptr_q] ||
      job_done[comp_ptr_q]) && !issued[comp_ptr_q];
  assign comp_start = (comp_state_q == C_IDLE) && comp_ready && !ring_full && !abort_valid;
  assign comp_done = (comp_state_q == C_WAIT) && wr_done_valid;
  assign comp_ok = (wr_done[HSL_DDONE_RESP_LSB+:2] == HSL_RESP_OKAY);

  // HAND-OVER DECISION
  // Nothing is handed over or issued in a cycle that evaluates an abort, so
  // the abort always sees a settled slot.
  wire hand_raise;
  wire hand_skip;

  assign hand_raise = !hand_valid_q && !abort_valid && live[hand_ptr_q] && !passed[hand_ptr_q] &&
      !local_done[hand_ptr_q];
  assign hand_skip = !hand_valid_q && !abort_valid && live[hand_ptr_q] && !passed[hand_ptr_q] &&
      local_done[hand_ptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q  <= {SLOT_W{1'b0}};
      hand_ptr_q   <= {SLOT_W{1'b0}};
      comp_ptr_q   <= {SLOT_W{1'b0}};
      hand_valid_q <= 1'b0;
    end else begin
      if (land_valid) begin
        alloc_ptr_q <= next_slot(alloc_ptr_q);
      end
      if (hand_valid_q && seq_cmd_job_ready) begin
        hand_valid_q <= 1'b0;
        hand_ptr_q   <= next_slot(hand_ptr_q);
      end else if (hand_raise) begin
        hand_valid_q <= 1'b1;
      end else if (hand_skip) begin
        hand_ptr_q <= next_slot(hand_ptr_q);
      end
      if (comp_done && comp_ok) begin
        comp_ptr_q <= next_slot(comp_ptr_q);
      end
    end
  end

  // SLOTS
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = s;

      reg                 live_q;
      reg                 passed_q;
      reg                 local_q;
      reg                 taken_q;
      reg                 done_q;
      reg                 issued_q;
      reg                 abort_q;
      reg                 kill_early_q;
      reg  [HSL_JD_W-1:0] desc_q;
      reg  [   IDX_W-1:0] index_q;
      reg  [    ST_W-1:0] status_q;
      reg  [   ERR_W-1:0] err_code_q;
      reg  [   CLS_W-1:0] err_class_q;
      reg  [   CNT_W-1:0] tiles_done_q;
      reg  [   CNT_W-1:0] tiles_failed_q;
      reg  [   CNT_W-1:0] first_failed_q;
      reg  [   ERR_W-1:0] tile_code_q;
      reg  [   CLS_W-1:0] tile_class_q;
      reg  [   CNT_W-1:0] bytes_q;

      // Byte sum
      wire [   CNT_W-1:0] bytes_next;

      hsl_carry_select #(
          .WIDTH(CNT_W)
      ) u_bytes_sum (
          .a     (bytes_q),
          .b     (tile_bytes),
          .result(bytes_next)
      );

      wire land_here;
      wire hit;
      wire tile_here;
      wire job_here;
      wire take_here;
      wire free_here;

      assign land_here = land_valid && (alloc_ptr_q == SLOT_ID);
      assign hit = abort_valid && live_q && index_match[s] && !issued_q;
      assign tile_here = tile_valid_q && (tile_slot == SLOT_ID);
      assign job_here = job_valid_q && (job_slot == SLOT_ID);
      assign take_here = job_fire && (job_fire_slot == SLOT_ID);
      assign free_here = comp_done && comp_ok && (comp_ptr_q == SLOT_ID);

      // Control
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q   <= 1'b0;
          passed_q <= 1'b0;
          local_q  <= 1'b0;
          taken_q  <= 1'b0;
          done_q   <= 1'b0;
          issued_q <= 1'b0;
          abort_q  <= 1'b0;
        end else if (land_here) begin
          live_q   <= 1'b1;
          passed_q <= 1'b0;
          local_q  <= land_bad || land_aborted;
          taken_q  <= 1'b0;
          done_q   <= 1'b0;
          issued_q <= 1'b0;
          abort_q  <= 1'b0;
        end else if (free_here) begin
          live_q  <= 1'b0;
          abort_q <= 1'b0;
        end else begin
          if ((hand_raise || hand_skip) && (hand_ptr_q == SLOT_ID)) begin
            passed_q <= 1'b1;
          end
          if (hit && (!passed_q || local_q)) begin
            local_q <= 1'b1;
          end
          if (take_here) begin
            taken_q <= 1'b1;
            abort_q <= 1'b0;
          end else if (hit && passed_q && !local_q && !taken_q) begin
            abort_q <= 1'b1;
          end
          if (job_here) begin
            done_q <= 1'b1;
          end
          if (comp_start && (comp_ptr_q == SLOT_ID)) begin
            issued_q <= 1'b1;
          end
        end
      end

      // Early read kill
      // The read engine must stop a job's tile reads by the ABORT's B
      // handshake, a cycle before abort_q, so the index is matched on the
      // register write itself. A slot marked here without an abort next
      // cycle has no tile reads left, so the pulse is harmless there.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kill_early_q <= 1'b0;
        end else begin
          kill_early_q <= abort_write && live_q && !issued_q && (index_q == abort_write_index);
        end
      end

      // Descriptor and job outcome
      always @(posedge clk) begin
        if (land_here) begin
          desc_q  <= land_desc;
          index_q <= land_index;
          if (land_aborted) begin
            status_q    <= HSL_JOB_ABORTED;
            err_code_q  <= HSL_ERR_ABORTED;
            err_class_q <= HSL_CLASS_NONE;
          end else if (land_bad) begin
            status_q    <= HSL_JOB_BAD_DESC;
            err_code_q  <= land_err_code;
            err_class_q <= HSL_CLASS_CHECK;
          end else begin
            status_q    <= HSL_JOB_OK;
            err_code_q  <= HSL_ERR_NONE;
            err_class_q <= HSL_CLASS_NONE;
          end
        end else if (hit && (!passed_q || local_q)) begin
          status_q    <= HSL_JOB_ABORTED;
          err_code_q  <= HSL_ERR_ABORTED;
          err_class_q <= HSL_CLASS_NONE;
        end else if (job_here) begin
          status_q    <= job_status;
          err_code_q  <= job_err_code;
          err_class_q <= job_err_class;
        end
      end

      // Tile accounting
      // The first failed tile is the lowest failing index, whatever the
      // order in which the tiles are reported.
      always @(posedge clk) begin
        if (land_here) begin
          tiles_done_q   <= {CNT_W{1'b0}};
          tiles_failed_q <= {CNT_W{1'b0}};
          first_failed_q <= HSL_CE_NO_FAILED_TILE;
          tile_code_q    <= HSL_ERR_NONE;
          tile_class_q   <= HSL_CLASS_NONE;
          bytes_q        <= {CNT_W{1'b0}};
        end else if (tile_here) begin
          tiles_done_q <= tiles_done_q + CNT_ONE;
          bytes_q      <= bytes_next;
          if (tile_failed) begin
            tiles_failed_q <= tiles_failed_q + CNT_ONE;
          end
          if (tile_failed && ({{(CNT_W - TILE_W) {1'b0}}, tile_index} < first_failed_q)) begin
            first_failed_q <= {{(CNT_W - TILE_W) {1'b0}}, tile_index};
            tile_code_q    <= tile_err_code;
            tile_class_q   <= tile_err_class;
          end
        end
      end

      assign live[s] = live_q;
      assign passed[s] = passed_q;
      assign local_done[s] = local_q;
      assign job_done[s] = done_q;
      assign issued[s] = issued_q;
      assign abort_hold[s] = abort_q;
      assign read_kill[s] = abort_q || kill_early_q;
      assign index_match[s] = (index_q == abort_index);
      assign slot_index[s*IDX_W+:IDX_W] = index_q;
      assign slot_status[s*ST_W+:ST_W] = status_q;
      assign slot_err_code[s*ERR_W+:ERR_W] = err_code_q;
      assign slot_err_class[s*CLS_W+:CLS_W] = err_class_q;
      assign slot_tiles_done[s*CNT_W+:CNT_W] = tiles_done_q;
      assign slot_tiles_failed[s*CNT_W+:CNT_W] = tiles_failed_q;
      assign slot_first_failed[s*CNT_W+:CNT_W] = first_failed_q;
      assign slot_tile_code[s*ERR_W+:ERR_W] = tile_code_q;
      assign slot_tile_class[s*CLS_W+:CLS_W] = tile_class_q;
      assign slot_bytes[s*CNT_W+:CNT_W] = bytes_q;
      assign slot_tag[s*HSL_JD_TAG_W+:HSL_JD_TAG_W] = desc_q[HSL_JD_TAG_LSB+:HSL_JD_TAG_W];
      assign cmd_job_ctx[s*CTX_W+:CTX_W] = {
        {(HSL_JCTX_SQ_INDEX_W - IDX_W) {1'b0}}, index_q, desc_q
      };
    end

    for (s = SLOTS; s < PICK; s = s + 1) begin : g_empty
      assign live[s]                                = 1'b0;
      assign passed[s]                              = 1'b0;
      assign local_done[s]                          = 1'b0;
      assign job_done[s]                            = 1'b0;
      assign issued[s]                              = 1'b0;
      assign index_match[s]                         = 1'b0;
      assign slot_index[s*IDX_W+:IDX_W]             = {IDX_W{1'b0}};
      assign slot_status[s*ST_W+:ST_W]              = {ST_W{1'b0}};
      assign slot_err_code[s*ERR_W+:ERR_W]          = {ERR_W{1'b0}};
      assign slot_err_class[s*CLS_W+:CLS_W]         = {CLS_W{1'b0}};
      assign slot_tiles_done[s*CNT_W+:CNT_W]        = {CNT_W{1'b0}};
      assign slot_tiles_failed[s*CNT_W+:CNT_W]      = {CNT_W{1'b0}};
      assign slot_first_failed[s*CNT_W+:CNT_W]      = {CNT_W{1'b0}};
      assign slot_tile_code[s*ERR_W+:ERR_W]         = {ERR_W{1'b0}};
      assign slot_tile_class[s*CLS_W+:CLS_W]        = {CLS_W{1'b0}};
      assign slot_bytes[s*CNT_W+:CNT_W]             = {CNT_W{1'b0}};
      assign slot_tag[s*HSL_JD_TAG_W+:HSL_JD_TAG_W] = {HSL_JD_TAG_W{1'b0}};
    end
  endgenerate

  // COMPLETION ENTRY
  wire [        ST_W-1:0] c_status;
  wire [       ERR_W-1:0] c_err_code;
  wire [       CLS_W-1:0] c_err_class;
  wire [       CNT_W-1:0] c_tiles_done;
  wire [       CNT_W-1:0] c_tiles_failed;
  wire [       CNT_W-1:0] c_first_failed;
  wire [       ERR_W-1:0] c_tile_code;
  wire [       CLS_W-1:0] c_tile_class;
  wire [       CNT_W-1:0] c_bytes;
  wire [HSL_JD_TAG_W-1:0] c_tag;
  wire [       IDX_W-1:0] c_index;
  wire                    c_job_failed;
  wire                    c_tile_failed;
  reg  [    HSL_CE_W-1:0] entry;

  assign c_status       = slot_status[comp_ptr_q*ST_W+:ST_W];
  assign c_err_code     = slot_err_code[comp_ptr_q*ERR_W+:ERR_W];
  assign c_err_class    = slot_err_class[comp_ptr_q*CLS_W+:CLS_W];
  assign c_tiles_done   = slot_tiles_done[comp_ptr_q*CNT_W+:CNT_W];
  assign c_tiles_failed = slot_tiles_failed[comp_ptr_q*CNT_W+:CNT_W];
  assign c_first_failed = slot_first_failed[comp_ptr_q*CNT_W+:CNT_W];
  assign c_tile_code    = slot_tile_code[comp_ptr_q*ERR_W+:ERR_W];
  assign c_tile_class   = slot_tile_class[comp_ptr_q*CLS_W+:CLS_W];
  assign c_bytes        = slot_bytes[comp_ptr_q*CNT_W+:CNT_W];
  assign c_tag          = slot_tag[comp_ptr_q*HSL_JD_TAG_W+:HSL_JD_TAG_W];
  assign c_index        = slot_index[comp_ptr_q*IDX_W+:IDX_W];
  // The sequencer's TILE_ERRORS carries the code of the tile that failed first
  // in time, so the code of the lowest failed index is taken from the slot.
  assign c_job_failed   = (c_status != HSL_JOB_OK) && (c_status != HSL_JOB_TILE_ERRORS);
  assign c_tile_failed  = (c_tiles_failed != {CNT_W{1'b0}});

  always @(*) begin
    entry = {HSL_CE_W{1'b0}};
    entry[HSL_CE_JOB_TAG_LSB+:HSL_JD_TAG_W] = c_tag;
    if (c_job_failed) begin
      entry[HSL_CE_STATUS_LSB+:ST_W]     = c_status;
      entry[HSL_CE_ERR_CODE_LSB+:ERR_W]  = c_err_code;
      entry[HSL_CE_ERR_CLASS_LSB+:CLS_W] = c_err_class;
    end else if (c_tile_failed) begin
      entry[HSL_CE_STATUS_LSB+:ST_W]     = HSL_JOB_TILE_ERRORS;
      entry[HSL_CE_ERR_CODE_LSB+:ERR_W]  = c_tile_code;
      entry[HSL_CE_ERR_CLASS_LSB+:CLS_W] = c_tile_class;
    end else begin
      entry[HSL_CE_STATUS_LSB+:ST_W]     = HSL_JOB_OK;
      entry[HSL_CE_ERR_CODE_LSB+:ERR_W]  = HSL_ERR_NONE;
      entry[HSL_CE_ERR_CLASS_LSB+:CLS_W] = HSL_CLASS_NONE;
    end
    entry[HSL_CE_PHASE_BIT] = phase_q;
    entry[HSL_CE_FIRST_FAILED_LSB+:CNT_W] = c_first_failed;
    entry[HSL_CE_TILES_DONE_LSB+:CNT_W] = c_tiles_done;
    entry[HSL_CE_TILES_FAILED_LSB+:CNT_W] = c_tiles_failed;
    entry[HSL_CE_BYTES_LSB+:CNT_W] = c_bytes;
    entry[HSL_CE_SQ_INDEX_LSB+:IDX_W] = c_index;
  end

  // COMPLETION WRITER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_state_q <= C_IDLE;
      tail_q       <= {IDX_W{1'b0}};
      phase_q      <= 1'b1;
    end else begin
      case (comp_state_q)
        C_IDLE: begin
          if (comp_start) begin
            comp_state_q <= C_ADDR;
          end
        end
        C_ADDR:  comp_state_q <= C_REQ;
        C_REQ: begin
          if (wr_req_ready) begin
            comp_state_q <= C_WAIT;
          end
        end
        C_WAIT: begin
          if (wr_done_valid) begin
            if (comp_ok) begin
              comp_state_q <= C_IDLE;
              tail_q       <= tail_next;
              if (tail_next == {IDX_W{1'b0}}) begin
                phase_q <= !phase_q;
              end
            end else begin
              comp_state_q <= C_HALT;
            end
          end
        end
        default: comp_state_q <= C_HALT;
      endcase
    end
  end

  // CQ_BASE + 32 * tail is added in two cycles, the low 32 bits first.
  always @(posedge clk) begin
    if (comp_start) begin
      entry_q   <= entry;
      addr_lo_q <= {1'b0, cq_base[31:ENTRY_SHIFT]} + {{(LO_W - IDX_W) {1'b0}}, tail_q};
    end
    if (comp_state_q == C_ADDR) begin
      req_addr_q <= {
        cq_base[39:32] + {7'd0, addr_lo_q[LO_W-1]}, addr_lo_q[LO_W-2:0], {ENTRY_SHIFT{1'b0}}
      };
    end
  end

  // OUTPUTS
  assign slot_free = !live[alloc_ptr_q];
  assign slot_alloc = alloc_ptr_q;
  assign abort_pending = pending_q;
  assign abort_pending_index = pending_index_q;
  assign cq_tail = tail_q;
  assign cq_full = ring_full;
  assign completion_event = comp_done && comp_ok;
  assign fatal_event = comp_done && !comp_ok;
  assign jobs_busy = |live;
  assign cmd_job_live = live[SLOTS-1:0];
  assign cmd_seq_job_valid = hand_valid_q;
  assign cmd_seq_job_slot = hand_ptr_q;
  assign cmd_seq_abort = abort_hold;
  assign cmd_seq_tile_ready = results_ready_q;
  assign cmd_seq_job_done_ready = results_ready_q;
  assign wr_req_valid = (comp_state_q == C_REQ);
  assign wr_data = entry_q;
  assign wr_done_ready = (comp_state_q == C_WAIT);
  assign prf_job_done = comp_done && comp_ok;
  assign prf_cq_full = (comp_state_q == C_IDLE) && comp_ready && ring_full;

  assign wr_req[HSL_DREQ_ADDR_LSB+:HSL_ADDR_W] = req_addr_q;
  assign wr_req[HSL_DREQ_BYTES_LSB+:HSL_DREQ_BYTES_W] = ENTRY_BYTES;
  assign wr_req[HSL_DREQ_CLASS_LSB+:HSL_CLASS_W] = HSL_CLASS_COMPLETION;
  assign wr_req[HSL_DREQ_SLOT_LSB+:HSL_SLOT_W] = comp_ptr_q;
  assign wr_req[HSL_DREQ_TAG_LSB+:HSL_DREQ_TAG_W] = WRITE_TAG;
  assign wr_req[HSL_DREQ_GLB_LSB+:HSL_GLB_ADDR_W] = NO_GLB;

endmodule

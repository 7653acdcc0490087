// Tile checks, capacity bound and the Load phase of the tile sequencer.
module hsl_seq_load #(
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
    cmd_job_ctx,
    td_valid,
    td_ready,
    td_slot,
    td_index,
    td_desc,
    td_resp,
    job_kill,
    job_split_change,
    head_valid,
    head_slot,
    topo_ready,
    seq_dma_load_req_valid,
    dma_seq_load_req_ready,
    seq_dma_load_req,
    load_done_valid,
    load_done,
    anchor_release_valid,
    anchor_release_parity,
    seq_release_valid,
    seq_release_parity,
    ready_valid,
    ready_ready,
    ready_tctx,
    ready_header_only,
    ready_status,
    local_tile_valid,
    local_tile_ready,
    local_tile,
    load_drop_valid,
    load_drop_slot,
    busy,
    stall_dma
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;

  // DESCRIPTOR QUEUE
  input wire td_valid;
  output wire td_ready;
  input wire [HSL_SLOT_W-1:0] td_slot;
  input wire [HSL_TILE_IDX_W-1:0] td_index;
  input wire [HSL_DATA_W-1:0] td_desc;
  input wire [HSL_AXI_RESP_W-1:0] td_resp;

  // JOB STATE
  input wire [HSL_NUM_SLOTS-1:0] job_kill;
  input wire [HSL_NUM_SLOTS-1:0] job_split_change;
  input wire head_valid;
  input wire [HSL_SLOT_W-1:0] head_slot;
  input wire [HSL_NUM_SLOTS-1:0] topo_ready;

  // LOAD REQUESTS
  output wire seq_dma_load_req_valid;
  input wire dma_seq_load_req_ready;
  output wire [HSL_DREQ_W-1:0] seq_dma_load_req;
  input wire load_done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_DDONE_W-1:0] load_done;  // tag and slot are not needed
  /* verilator lint_on UNUSEDSIGNAL */

  // HALF RELEASE FROM EXECUTE
  input wire anchor_release_valid;
  input wire anchor_release_parity;
  input wire seq_release_valid;
  input wire seq_release_parity;

  // LOADED TILE
  output wire ready_valid;
  input wire ready_ready;
  output wire [HSL_TCTX_W-1:0] ready_tctx;
  output wire ready_header_only;
  output wire [HSL_STATUS_W-1:0] ready_status;

  // TILES LEAVING HERE
  output wire local_tile_valid;
  input wire local_tile_ready;
  output wire [HSL_TRES_W-1:0] local_tile;
  output wire load_drop_valid;
  output wire [HSL_SLOT_W-1:0] load_drop_slot;

  output wire busy;
  output wire stall_dma;

  localparam integer BANK_SHIFT = GLB_ROW_W + HSL_BEAT_SHIFT;
  localparam integer CMP_W = 40;
  localparam integer RATIO_W = 8;
  localparam integer HEADER_WORDS = HSL_RH_W / HSL_DATA_W;
  localparam integer SLOT_SPACE = 1 << HSL_SLOT_W;
  localparam integer SLOT_PAD = SLOT_SPACE - HSL_NUM_SLOTS;

  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CHECK1 = 4'd1;
  localparam [3:0] ST_CHECK2 = 4'd2;
  localparam [3:0] ST_CHECK3 = 4'd3;
  localparam [3:0] ST_CHECK4 = 4'd4;
  localparam [3:0] ST_CHECK5 = 4'd5;
  localparam [3:0] ST_CLAIM = 4'd6;
  localparam [3:0] ST_REQ_ANCHOR = 4'd7;
  localparam [3:0] ST_REQ_QUERY = 4'd8;
  localparam [3:0] ST_WAIT = 4'd9;
  localparam [3:0] ST_OUT = 4'd10;
  localparam [3:0] ST_LOCAL = 4'd11;

  // LOAD TAGS
  localparam [HSL_DREQ_TAG_W-1:0] TAG_ANCHOR = 4'd0;
  localparam [HSL_DREQ_TAG_W-1:0] TAG_QUERY = 4'd1;

  reg  [                      3:0] state_q;
  reg  [           HSL_SLOT_W-1:0] slot_q;
  reg  [       HSL_TILE_IDX_W-1:0] index_q;
  // Reserved descriptor bits are kept but never read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [             HSL_TD_W-1:0] desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                              parity_q;
  reg                              next_parity_q;
  reg  [                      1:0] anchor_busy_q;
  reg  [                      1:0] seq_busy_q;
  reg  [         HSL_STATUS_W-1:0] status_q;
  reg  [           HSL_TRES_W-1:0] local_q;
  reg  [                      1:0] dones_q;
  reg  [                      1:0] dones_due_q;
  reg                              load_error_q;
  reg  [            HSL_ERR_W-1:0] load_code_q;
  reg  [          HSL_CLASS_W-1:0] load_class_q;

  // PADDED SLOT VIEWS
  // Reads indexed by a slot go through copies padded to four entries, so the
  // unused slot code reads zero instead of past the end of the array.
  wire [SLOT_SPACE*HSL_JCTX_W-1:0] job_ctx_pad;
  wire [           SLOT_SPACE-1:0] kill_pad;
  wire [           SLOT_SPACE-1:0] split_change_pad;

  assign job_ctx_pad = {{(SLOT_PAD * HSL_JCTX_W) {1'b0}}, cmd_job_ctx};
  assign kill_pad = {{SLOT_PAD{1'b0}}, job_kill};
  assign split_change_pad = {{SLOT_PAD{1'b0}}, job_split_change};

  wire [SLOT_SPACE-1:0] topo_ready_pad;

  assign topo_ready_pad = {{SLOT_PAD{1'b0}}, topo_ready};

  // TILE FIELDS
  wire [ HSL_ANCHOR_CNT_W-1:0] anchors;
  wire [       HSL_QPOS_W-1:0] query_len;
  wire [   HSL_JD_BANKS_W-1:0] anchor_banks;
  wire [   HSL_JD_BANKS_W-1:0] ir_banks;
  wire [   HSL_JD_BANKS_W-1:0] seq_banks;
  wire [   HSL_JD_BANKS_W-1:0] topo_banks;
  wire [          RATIO_W-1:0] rho_c;
  wire [          RATIO_W-1:0] rho_p;
  wire [HSL_JD_BIN_SIZE_W-1:0] bin_size;

  assign anchors = desc_q[HSL_TD_ANCHOR_COUNT_LSB+:HSL_ANCHOR_CNT_W];
  assign query_len = desc_q[HSL_TD_QUERY_LEN_LSB+:HSL_QPOS_W];
  assign anchor_banks = job_ctx_pad[slot_q*HSL_JCTX_W+HSL_JD_ANCHOR_BANKS_LSB+:HSL_JD_BANKS_W];
  assign ir_banks = job_ctx_pad[slot_q*HSL_JCTX_W+HSL_JD_IR_BANKS_LSB+:HSL_JD_BANKS_W];
  assign seq_banks = job_ctx_pad[slot_q*HSL_JCTX_W+HSL_JD_SEQ_BANKS_LSB+:HSL_JD_BANKS_W];
  assign topo_banks = job_ctx_pad[slot_q*HSL_JCTX_W+HSL_JD_TOPO_BANKS_LSB+:HSL_JD_BANKS_W];
  assign rho_c = job_ctx_pad[slot_q*HSL_JCTX_W+HSL_JD_RHO_C_LSB+:RATIO_W];
  assign rho_p = job_ctx_pad[slot_q*HSL_JCTX_W+HSL_JD_RHO_P_LSB+:RATIO_W];
  assign bin_size = job_ctx_pad[slot_q*HSL_JCTX_W+HSL_JD_BIN_SIZE_LSB+:HSL_JD_BIN_SIZE_W];

  // HALF BASES
  wire [HSL_GLB_ADDR_W-1:0] anchor_base;
  wire [HSL_GLB_ADDR_W-1:0] ir_base;
  wire [HSL_GLB_ADDR_W-1:0] ir_words;
  wire [HSL_GLB_ADDR_W-1:0] seq_base;

  /* verilator lint_off PINCONNECTEMPTY */
  hsl_glb_map #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_map (
      .anchor_banks(anchor_banks),
      .ir_banks    (ir_banks),
      .seq_banks   (seq_banks),
      .topo_banks  (topo_banks),
      .half        (parity_q),
      .anchor_base (anchor_base),
      .anchor_words(),
      .ir_base     (ir_base),
      .ir_words    (ir_words),
      .seq_base    (seq_base),
      .seq_words   (),
      .topo_base   (),
      .topo_words  (),
      .split_error ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CAPACITY BOUND
  // Bank sizes are powers of two, so every bank term is a shift. The IR term
  // takes one multiply and two adds, one per check state.
  reg  [     15:0] ratio_sum_q;
  reg  [CMP_W-1:0] query_words_q;
  reg  [CMP_W-1:0] ir_product_q;
  reg  [CMP_W-1:0] ir_need_q;
  reg              fits_q;
  reg              bad_tile_q;
  reg              no_room_q;

  wire [CMP_W-1:0] anchor_bytes;
  wire [CMP_W-1:0] anchor_room;
  wire [CMP_W-1:0] seq_room;
  wire [CMP_W-1:0] ir_room;
  wire [CMP_W-1:0] topo_room;
  wire [CMP_W-1:0] anchors_wide;

  assign anchors_wide = {{(CMP_W - HSL_ANCHOR_CNT_W) {1'b0}}, anchors};
  assign anchor_bytes = anchors_wide << 4;
  assign anchor_room = {{(CMP_W - HSL_JD_BANKS_W) {1'b0}}, anchor_banks} << BANK_SHIFT;
  assign seq_room = {{(CMP_W - HSL_JD_BANKS_W) {1'b0}}, seq_banks} << GLB_ROW_W;
  assign ir_room = {{(CMP_W - HSL_JD_BANKS_W) {1'b0}}, ir_banks} << BANK_SHIFT;
  assign topo_room = {{(CMP_W - HSL_JD_BANKS_W) {1'b0}}, topo_banks} << BANK_SHIFT;

  // LOAD REQUEST
  reg                         req_valid_q;
  reg  [      HSL_DREQ_W-1:0] req_q;
  wire                        req_fire;
  wire [HSL_DREQ_BYTES_W-1:0] anchor_req_bytes;
  wire [HSL_DREQ_BYTES_W-1:0] query_req_bytes;
  wire                        done_error;
  wire [                 1:0] done_resp;
  wire                        killed;
  wire                        loads_back;

  assign req_fire = req_valid_q && dma_seq_load_req_ready;
  assign anchor_req_bytes = {
    {(HSL_DREQ_BYTES_W - HSL_ANCHOR_CNT_W - 4) {1'b0}}, anchors + 1'b1, 4'd0
  } & ~{{(HSL_DREQ_BYTES_W - 5) {1'b0}}, 5'h1f};
  assign query_req_bytes = {query_words_q[HSL_DREQ_BYTES_W-6:0], 5'd0};
  assign done_resp = load_done[HSL_DDONE_RESP_LSB+:2];
  assign done_error = done_resp[1];
  assign loads_back = (dones_q == dones_due_q);
  assign killed = kill_pad[slot_q];

  // QUEUE HEAD DECISION
  wire head_killed;
  wire head_bad_desc;
  wire head_blocked;
  wire take_head;

  assign head_killed = kill_pad[td_slot];
  assign head_bad_desc = td_resp[1];
  assign head_blocked = split_change_pad[td_slot] && !(head_valid && (head_slot == td_slot));
  assign take_head = (state_q == ST_IDLE) && td_valid &&
      (head_killed || head_bad_desc || !head_blocked);
  assign td_ready = take_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      slot_q        <= {HSL_SLOT_W{1'b0}};
      index_q       <= {HSL_TILE_IDX_W{1'b0}};
      desc_q        <= {HSL_TD_W{1'b0}};
      parity_q      <= 1'b0;
      next_parity_q <= 1'b0;
      status_q      <= HSL_REC_OK;
      local_q       <= {HSL_TRES_W{1'b0}};
      dones_q       <= 2'd0;
      dones_due_q   <= 2'd2;
      load_error_q  <= 1'b0;
      load_code_q   <= HSL_ERR_NONE;
      load_class_q  <= HSL_CLASS_NONE;
      req_valid_q   <= 1'b0;
      req_q         <= {HSL_DREQ_W{1'b0}};
      ratio_sum_q   <= 16'd0;
      query_words_q <= {CMP_W{1'b0}};
      ir_product_q  <= {CMP_W{1'b0}};
      ir_need_q     <= {CMP_W{1'b0}};
      fits_q        <= 1'b0;
      bad_tile_q    <= 1'b0;
      no_room_q     <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (take_head) begin
            slot_q  <= td_slot;
            index_q <= td_index;
            desc_q  <= td_desc;
            if (head_killed) begin
              state_q <= ST_IDLE;
            end else if (head_bad_desc) begin
              local_q <= {
                {(HSL_TRES_W - HSL_TRES_BYTES_LSB) {1'b0}},
                HSL_CLASS_TILE_DESC,
                (td_resp == HSL_RESP_DECERR) ? HSL_ERR_RD_DECERR : HSL_ERR_RD_SLVERR,
                HSL_REC_BUS_ERROR,
                td_index,
                td_slot
              };
              state_q <= ST_LOCAL;
            end else begin
              parity_q      <= next_parity_q;
              next_parity_q <= !next_parity_q;
              state_q       <= ST_CHECK1;
            end
          end
        end

        // A result without a record waits for the job's image like any
        // other tile, and is dropped if the job fails meanwhile.
        ST_LOCAL: begin
          if (killed || (topo_ready_pad[slot_q] && local_tile_ready)) begin
            state_q <= ST_IDLE;
          end
        end

        ST_CHECK1: begin
          bad_tile_q <= (anchors == {HSL_ANCHOR_CNT_W{1'b0}}) ||
              (anchors > HSL_MAX_ANCHORS[HSL_ANCHOR_CNT_W-1:0]) || (query_len == {HSL_QPOS_W{1'b0}});
          no_room_q <= (desc_q[HSL_TD_RESULT_CAP_LSB+:HSL_TD_RESULT_CAP_W] <
              HEADER_WORDS[HSL_TD_RESULT_CAP_W-1:0]);
          ratio_sum_q <= {3'd0, rho_c, 5'd0} + {2'd0, rho_p, 6'd0};
          query_words_q <= ({{(CMP_W - HSL_QPOS_W) {1'b0}}, query_len} + 40'd127) >> 7;
          state_q <= ST_CHECK2;
        end

        ST_CHECK2: begin
          ir_product_q <= {{(CMP_W - 16) {1'b0}}, ratio_sum_q} * anchors_wide;
          fits_q <= (anchor_bytes <= anchor_room) && (query_words_q <= seq_room) &&
              ({{(CMP_W - HSL_JD_BIN_SIZE_W) {1'b0}}, bin_size} <= topo_room);
          state_q <= ST_CHECK3;
        end

        ST_CHECK3: begin
          ir_product_q <= ir_product_q + 40'd255;
          state_q <= ST_CHECK4;
        end

        ST_CHECK4: begin
          ir_need_q <= (anchors_wide << 3) + (ir_product_q >> 8);
          state_q   <= ST_CHECK5;
        end

        // A result capacity below the record header leaves no room for any
        // record, so the tile ends here without a write.
        ST_CHECK5: begin
          if (killed) begin
            state_q <= ST_IDLE;
          end else if (no_room_q) begin
            local_q <= {
              {(HSL_TRES_W - HSL_TRES_BYTES_LSB) {1'b0}},
              HSL_CLASS_RECORD,
              HSL_ERR_TRUNCATED,
              HSL_REC_TRUNCATED,
              index_q,
              slot_q
            };
            state_q <= ST_LOCAL;
          end else if (bad_tile_q) begin
            status_q <= HSL_REC_BAD_TILE;
            state_q  <= ST_OUT;
          end else if (!fits_q || (ir_need_q > ir_room)) begin
            status_q <= HSL_REC_CAPACITY;
            state_q  <= ST_OUT;
          end else begin
            status_q <= HSL_REC_OK;
            state_q  <= ST_CLAIM;
          end
        end

        ST_CLAIM: begin
          if (killed) begin
            state_q <= ST_IDLE;
          end else if (!anchor_busy_q[parity_q] && !seq_busy_q[parity_q]) begin
            req_valid_q <= 1'b1;
            req_q <= {
              anchor_base,
              TAG_ANCHOR,
              slot_q,
              HSL_CLASS_ANCHOR,
              anchor_req_bytes,
              desc_q[HSL_TD_ANCHOR_ADDR_LSB+:HSL_ADDR_W]
            };
            dones_q <= 2'd0;
            dones_due_q <= 2'd2;
            load_error_q <= 1'b0;
            load_code_q <= HSL_ERR_NONE;
            load_class_q <= HSL_CLASS_NONE;
            state_q <= ST_REQ_ANCHOR;
          end
        end

        // A job aborted while its anchor request waits sends no query
        // request, and only the anchor completion is waited for.
        ST_REQ_ANCHOR: begin
          if (req_fire && killed) begin
            req_valid_q <= 1'b0;
            dones_due_q <= 2'd1;
            state_q     <= ST_WAIT;
          end else if (req_fire) begin
            req_q <= {
              seq_base,
              TAG_QUERY,
              slot_q,
              HSL_CLASS_QUERY,
              query_req_bytes,
              desc_q[HSL_TD_QUERY_ADDR_LSB+:HSL_ADDR_W]
            };
            state_q <= ST_REQ_QUERY;
          end
        end

        ST_REQ_QUERY: begin
          if (req_fire) begin
            req_valid_q <= 1'b0;
            state_q     <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (loads_back) begin
            if (killed) begin
              state_q <= ST_IDLE;
            end else if (load_error_q) begin
              status_q <= HSL_REC_BUS_ERROR;
              state_q  <= ST_OUT;
            end else begin
              state_q <= ST_OUT;
            end
          end
        end

        ST_OUT: begin
          if (ready_ready) begin
            state_q <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase

      // first error response of the tile
      if (load_done_valid) begin
        dones_q <= dones_q + 2'd1;
        if (done_error && !load_error_q) begin
          load_error_q <= 1'b1;
          load_code_q  <= (done_resp == HSL_RESP_DECERR) ? HSL_ERR_RD_DECERR : HSL_ERR_RD_SLVERR;
          load_class_q <= load_done[HSL_DDONE_CLASS_LSB+:HSL_CLASS_W];
        end
      end
    end
  end

  // HALF OWNERSHIP
  // Anchor and sequence halves are claimed at the first request and given
  // back by Execute, or here when the tile ends without running.
  wire claim;
  wire give_back;

  assign claim = (state_q == ST_CLAIM) && !killed && !anchor_busy_q[parity_q] &&
      !seq_busy_q[parity_q];
  assign give_back = (state_q == ST_WAIT) && loads_back && (killed || load_error_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_busy_q <= 2'b00;
      seq_busy_q    <= 2'b00;
    end else begin
      if (anchor_release_valid) begin
        anchor_busy_q[anchor_release_parity] <= 1'b0;
      end
      if (seq_release_valid) begin
        seq_busy_q[seq_release_parity] <= 1'b0;
      end
      if (give_back) begin
        anchor_busy_q[parity_q] <= 1'b0;
        seq_busy_q[parity_q]    <= 1'b0;
      end
      if (claim) begin
        anchor_busy_q[parity_q] <= 1'b1;
        seq_busy_q[parity_q]    <= 1'b1;
      end
    end
  end

  // OUTPUTS
  wire header_only;

  assign header_only = (status_q != HSL_REC_OK);

  assign seq_dma_load_req_valid = req_valid_q;
  assign seq_dma_load_req = req_q;

  assign ready_valid = (state_q == ST_OUT);
  assign ready_header_only = header_only;
  assign ready_status = status_q;
  assign ready_tctx = {
    1'b0,
    parity_q,
    {(HSL_GLB_ADDR_W - HSL_CLASS_W - HSL_ERR_W) {1'b0}},
    load_class_q,
    load_code_q,
    seq_base,
    ir_words,
    ir_base,
    anchor_base,
    desc_q[HSL_TD_RESULT_CAP_LSB+:HSL_TD_RESULT_CAP_W],
    desc_q[HSL_TD_RESULT_ADDR_LSB+:HSL_ADDR_W],
    query_len,
    anchors,
    desc_q[HSL_TD_READ_ID_LSB+:HSL_TD_READ_ID_W],
    index_q,
    slot_q
  };

  assign local_tile_valid = (state_q == ST_LOCAL) && !killed && topo_ready_pad[slot_q];
  assign local_tile = local_q;

  assign load_drop_valid = ((state_q == ST_IDLE) && take_head && head_killed) ||
      (((state_q == ST_CHECK5) || (state_q == ST_CLAIM)) && killed) ||
      ((state_q == ST_WAIT) && loads_back && killed) || ((state_q == ST_LOCAL) && killed);
  assign load_drop_slot = (state_q == ST_IDLE) ? td_slot : slot_q;

  assign busy = (state_q != ST_IDLE) || td_valid;

  // The cycle after the last done is not a wait, though the state leaves only then.
  assign stall_dma = ((state_q == ST_WAIT) && !loads_back) || (state_q == ST_REQ_ANCHOR) ||
      (state_q == ST_REQ_QUERY);

endmodule

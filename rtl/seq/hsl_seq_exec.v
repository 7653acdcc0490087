// Execute sequencing, the operation bus and the PE array mode register.
module hsl_seq_exec (
    clk,
    rst_n,
    ready_valid,
    ready_ready,
    ready_tctx,
    ready_header_only,
    ready_status,
    load_busy,
    job_kill,
    exec_slot,
    exec_topo_ready,
    exec_topo_half,
    exec_topo_base,
    exec_start,
    active_topo_base,
    seq_xcmd,
    seq_pea_cmd_valid,
    pea_seq_cmd_ready,
    pea_seq_done_valid,
    seq_pea_done_ready,
    pea_seq_done_op,
    seq_gpf_cmd_valid,
    gpf_seq_cmd_ready,
    gpf_seq_done_valid,
    seq_gpf_done_ready,
    seq_flt_cmd_valid,
    flt_seq_cmd_ready,
    flt_seq_done_valid,
    seq_flt_done_ready,
    flt_seq_done_op,
    seq_tbk_cmd_valid,
    tbk_seq_cmd_ready,
    tbk_seq_done_valid,
    seq_tbk_done_ready,
    anchor_release_valid,
    anchor_release_parity,
    seq_release_valid,
    seq_release_parity,
    exec_drop_valid,
    exec_drop_slot,
    seq_pea_mode,
    item_req_valid,
    item_req_mode,
    item_grant,
    item_pending,
    item_issue,
    items_idle,
    stall_gpf_wait,
    stall_mode
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  // LOADED TILE
  input wire ready_valid;
  output wire ready_ready;
  input wire [HSL_TCTX_W-1:0] ready_tctx;
  input wire ready_header_only;
  input wire [HSL_STATUS_W-1:0] ready_status;
  input wire load_busy;

  input wire [HSL_NUM_SLOTS-1:0] job_kill;

  // TOPOLOGY
  output wire [HSL_SLOT_W-1:0] exec_slot;
  input wire exec_topo_ready;
  input wire exec_topo_half;
  input wire [HSL_GLB_ADDR_W-1:0] exec_topo_base;
  output wire exec_start;
  output wire [HSL_GLB_ADDR_W-1:0] active_topo_base;

  // OPERATIONS
  output wire [HSL_XCMD_W-1:0] seq_xcmd;
  output wire seq_pea_cmd_valid;
  input wire pea_seq_cmd_ready;
  input wire pea_seq_done_valid;
  output wire seq_pea_done_ready;
  input wire [HSL_OP_W-1:0] pea_seq_done_op;
  output wire seq_gpf_cmd_valid;
  input wire gpf_seq_cmd_ready;
  input wire gpf_seq_done_valid;
  output wire seq_gpf_done_ready;
  output wire seq_flt_cmd_valid;
  input wire flt_seq_cmd_ready;
  input wire flt_seq_done_valid;
  output wire seq_flt_done_ready;
  input wire [HSL_OP_W-1:0] flt_seq_done_op;
  output wire seq_tbk_cmd_valid;
  input wire tbk_seq_cmd_ready;
  input wire tbk_seq_done_valid;
  output wire seq_tbk_done_ready;

  // HALF RELEASE AND DROPS
  output wire anchor_release_valid;
  output wire anchor_release_parity;
  output wire seq_release_valid;
  output wire seq_release_parity;
  output wire exec_drop_valid;
  output wire [HSL_SLOT_W-1:0] exec_drop_slot;

  // MODE
  output wire [HSL_MODE_W-1:0] seq_pea_mode;
  input wire item_req_valid;
  input wire [HSL_MODE_W-1:0] item_req_mode;
  output wire item_grant;
  input wire item_pending;
  input wire item_issue;
  input wire items_idle;

  output wire stall_gpf_wait;
  output wire stall_mode;

  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LC = 4'd1;
  localparam [3:0] ST_LC_WAIT = 4'd2;
  localparam [3:0] ST_EDIT = 4'd3;
  localparam [3:0] ST_EDIT_WAIT = 4'd4;
  localparam [3:0] ST_GC = 4'd5;
  localparam [3:0] ST_GC_WAIT = 4'd6;
  localparam [3:0] ST_ALIGN = 4'd7;
  localparam [3:0] ST_ALIGN_WAIT = 4'd8;
  localparam [3:0] ST_RELEASE = 4'd9;
  localparam [3:0] ST_RELEASE_WAIT = 4'd10;
  localparam [3:0] ST_WRITEBACK = 4'd11;
  localparam [3:0] ST_END = 4'd12;
  localparam [3:0] ST_RELEASE_FLT = 4'd13;
  localparam [3:0] ST_RELEASE_TBK = 4'd14;

  // UNIT MASKS
  localparam integer UNIT_PEA = 0;
  localparam integer UNIT_GPF = 1;
  localparam integer UNIT_FLT = 2;
  localparam integer UNIT_TBK = 3;
  localparam integer SLOT_SPACE = 1 << HSL_SLOT_W;
  localparam integer SLOT_PAD = SLOT_SPACE - HSL_NUM_SLOTS;

  reg  [           3:0] state_q;
  reg  [HSL_TCTX_W-1:0] tctx_q;
  reg                   anchor_held_q;
  reg                   seq_held_q;
  reg  [           3:0] cmd_valid_q;
  reg  [HSL_XCMD_W-1:0] xcmd_q;
  reg  [           3:0] got_q;
  reg  [           1:0] ir_busy_q;
  reg  [           1:0] wb_parity_q;
  reg  [           1:0] wb_count_q;
  reg                   flt_released_q;

  wire                  bus_free;
  wire [           3:0] cmd_fire;
  wire                  killed;
  wire                  parity;
  wire                  ready_parity;
  wire                  ready_killed;
  wire [SLOT_SPACE-1:0] kill_pad;  // zero for the unused slot code

  assign kill_pad = {{SLOT_PAD{1'b0}}, job_kill};
  assign parity = tctx_q[HSL_TCTX_PARITY_BIT];
  assign killed = kill_pad[tctx_q[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W]];
  assign ready_parity = ready_tctx[HSL_TCTX_PARITY_BIT];
  assign ready_killed = kill_pad[ready_tctx[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W]];
  assign bus_free = (cmd_valid_q == 4'd0);
  assign cmd_fire = cmd_valid_q & {
    tbk_seq_cmd_ready, flt_seq_cmd_ready, gpf_seq_cmd_ready, pea_seq_cmd_ready
  };

  // DONE DECODE
  wire pea_done_lc;
  wire pea_done_gc;
  wire flt_done_wb;
  wire flt_done_exec;
  wire flt_done_release;

  assign pea_done_lc = pea_seq_done_valid && (pea_seq_done_op == HSL_OP_LC);
  assign pea_done_gc = pea_seq_done_valid && (pea_seq_done_op == HSL_OP_GC);
  assign flt_done_wb = flt_seq_done_valid && (flt_seq_done_op == HSL_OP_WRITEBACK);
  assign flt_done_exec = flt_seq_done_valid && (flt_seq_done_op != HSL_OP_WRITEBACK);
  assign flt_done_release = flt_seq_done_valid && (flt_seq_done_op == HSL_OP_RELEASE);

  assign seq_pea_done_ready = 1'b1;
  assign seq_gpf_done_ready = 1'b1;
  assign seq_flt_done_ready = 1'b1;
  assign seq_tbk_done_ready = 1'b1;

  wire [3:0] got_now;

  assign got_now = got_q | {
    tbk_seq_done_valid, flt_done_exec, gpf_seq_done_valid, pea_done_lc || pea_done_gc
  };

  // MODE CONTROL
  // Every operation carries its mode, so the register only waits for the
  // input and broadcast registers of the array to drain: it may change two
  // cycles after the last issue, and the first new-mode issue follows a
  // cycle later.
  reg  [HSL_MODE_W-1:0] mode_q;
  reg  [           1:0] gap_q;

  wire                  chain_req;
  wire                  any_req;
  wire [HSL_MODE_W-1:0] req_mode;
  wire                  pending;
  wire                  switching;
  wire                  resting;
  wire [HSL_MODE_W-1:0] next_mode;
  wire                  chain_grant;
  wire                  pea_issue;

  assign chain_req = ((state_q == ST_LC) || (state_q == ST_GC)) && bus_free && !killed;
  assign any_req = chain_req || item_req_valid;
  assign req_mode = chain_req ? HSL_MODE_CHAIN : item_req_mode;
  assign pending = cmd_valid_q[UNIT_PEA] || item_pending;
  assign switching = any_req && (req_mode != mode_q) && (gap_q >= 2'd2) && !pending;
  // With no tile in Execute the array returns to idle, so that the mode
  // counters see only cycles of real work.
  assign resting = (state_q == ST_IDLE) && !any_req && !pending && (gap_q >= 2'd2);
  assign next_mode = switching ? req_mode : resting ? HSL_MODE_IDLE : mode_q;
  assign chain_grant = chain_req && (next_mode == HSL_MODE_CHAIN);
  assign item_grant = item_req_valid && !chain_req && (next_mode == item_req_mode);
  assign pea_issue = cmd_fire[UNIT_PEA] || item_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= HSL_MODE_IDLE;
      gap_q  <= 2'd3;
    end else begin
      mode_q <= next_mode;
      if (pea_issue) begin
        gap_q <= 2'd1;
      end else if (gap_q != 2'd3) begin
        gap_q <= gap_q + 2'd1;
      end
    end
  end

  assign seq_pea_mode = mode_q;

  // OPERATION ISSUE
  reg  [             3:0] issue_units;
  reg  [    HSL_OP_W-1:0] issue_op;
  reg  [HSL_STATUS_W-1:0] issue_status;
  reg  [  HSL_TCTX_W-1:0] issue_tctx;
  reg                     issue;
  reg                     take;
  reg  [             3:0] state_next;

  wire                    ir_free;
  wire [  HSL_TCTX_W-1:0] start_tctx;

  assign ir_free = !ir_busy_q[ready_parity];
  assign start_tctx = {
    exec_topo_half,
    ready_tctx[HSL_TCTX_PARITY_BIT],
    exec_topo_base,
    ready_tctx[HSL_TCTX_TOPO_BASE_LSB-1:0]
  };

  always @(*) begin
    issue        = 1'b0;
    take         = 1'b0;
    issue_units  = 4'd0;
    issue_op     = HSL_OP_LC;
    issue_status = HSL_REC_OK;
    issue_tctx   = tctx_q;
    state_next   = state_q;
    case (state_q)
      ST_IDLE: begin
        if (ready_valid && ready_killed) begin
          take = 1'b1;
        end else if (ready_valid && ir_free && ready_header_only && bus_free && exec_topo_ready) begin
          take         = 1'b1;
          issue        = 1'b1;
          issue_units  = 4'b0100;
          issue_op     = HSL_OP_WRITEBACK;
          issue_status = ready_status;
          issue_tctx   = ready_tctx;
        end else if (ready_valid && ir_free && !ready_header_only && exec_topo_ready) begin
          take       = 1'b1;
          state_next = ST_LC;
        end
      end
      ST_LC: begin
        if (killed) begin
          state_next = ST_END;
        end else if (chain_grant) begin
          issue       = 1'b1;
          issue_units = 4'b0111;
          issue_op    = HSL_OP_LC;
          state_next  = ST_LC_WAIT;
        end
      end
      ST_LC_WAIT: begin
        if (got_now[2:0] == 3'b111) begin
          state_next = killed ? ST_END : ST_EDIT;
        end
      end
      ST_EDIT: begin
        if (killed) begin
          state_next = ST_END;
        end else if (bus_free) begin
          issue       = 1'b1;
          issue_units = 4'b0100;
          issue_op    = HSL_OP_EDIT;
          state_next  = ST_EDIT_WAIT;
        end
      end
      ST_EDIT_WAIT: begin
        if (got_now[UNIT_FLT]) begin
          state_next = killed ? ST_END : ST_GC;
        end
      end
      ST_GC: begin
        if (killed) begin
          state_next = ST_END;
        end else if (chain_grant) begin
          issue       = 1'b1;
          issue_units = 4'b0101;
          issue_op    = HSL_OP_GC;
          state_next  = ST_GC_WAIT;
        end
      end
      ST_GC_WAIT: begin
        if (got_now[UNIT_FLT] && got_now[UNIT_PEA]) begin
          state_next = killed ? ST_END : ST_ALIGN;
        end
      end
      ST_ALIGN: begin
        if (killed) begin
          state_next = ST_END;
        end else if (bus_free) begin
          issue       = 1'b1;
          issue_units = 4'b1100;
          issue_op    = HSL_OP_ALIGN;
          state_next  = ST_ALIGN_WAIT;
        end
      end
      ST_ALIGN_WAIT: begin
        if (got_now[UNIT_FLT] && got_now[UNIT_TBK]) begin
          state_next = killed ? ST_RELEASE : ST_WRITEBACK;
        end else if (killed && got_now[UNIT_TBK]) begin
          state_next = ST_RELEASE;
        end
      end

      // The filter is released first, so that it stops making items. The
      // rows then take the items still queued, and traceback frees those
      // after its own RELEASE.
      ST_RELEASE: begin
        if (bus_free) begin
          issue       = 1'b1;
          issue_units = 4'b0100;
          issue_op    = HSL_OP_RELEASE;
          state_next  = ST_RELEASE_FLT;
        end
      end
      ST_RELEASE_FLT: begin
        if (flt_released_q && items_idle) begin
          state_next = ST_RELEASE_TBK;
        end
      end
      ST_RELEASE_TBK: begin
        if (bus_free) begin
          issue       = 1'b1;
          issue_units = 4'b1000;
          issue_op    = HSL_OP_RELEASE;
          state_next  = ST_RELEASE_WAIT;
        end
      end
      ST_RELEASE_WAIT: begin
        if (got_now[UNIT_TBK]) begin
          state_next = ST_END;
        end
      end
      ST_WRITEBACK: begin
        if (bus_free) begin
          issue       = 1'b1;
          issue_units = 4'b0100;
          issue_op    = HSL_OP_WRITEBACK;
          state_next  = ST_IDLE;
        end
      end
      ST_END: begin
        state_next = ST_IDLE;
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  assign ready_ready = take;
  assign exec_slot = (state_q == ST_IDLE) ? ready_tctx[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W] :
      tctx_q[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W];
  assign exec_start = take && !ready_killed && !ready_header_only;

  // RELEASES
  // The anchor half frees at the array's LC done and the sequence half at
  // the end of alignment. A tile that ends early gives back what it holds.
  wire ending;
  wire wb_issue;
  wire drop_ready;

  assign ending = (state_q == ST_END);
  assign wb_issue = issue && (issue_op == HSL_OP_WRITEBACK);
  assign drop_ready = take && ready_killed;

  assign anchor_release_valid = (anchor_held_q && (pea_done_lc || ending)) ||
      (drop_ready && !ready_header_only);
  assign anchor_release_parity = drop_ready ? ready_parity : parity;
  assign seq_release_valid = (seq_held_q && ((state_q == ST_ALIGN_WAIT) &&
      (state_next != ST_ALIGN_WAIT) || ending)) || (drop_ready && !ready_header_only);
  assign seq_release_parity = drop_ready ? ready_parity : parity;
  assign exec_drop_valid = ending || drop_ready;
  assign exec_drop_slot = drop_ready ? ready_tctx[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W] :
      tctx_q[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      tctx_q         <= {HSL_TCTX_W{1'b0}};
      anchor_held_q  <= 1'b0;
      seq_held_q     <= 1'b0;
      cmd_valid_q    <= 4'd0;
      xcmd_q         <= {HSL_XCMD_W{1'b0}};
      got_q          <= 4'd0;
      ir_busy_q      <= 2'b00;
      wb_parity_q    <= 2'b00;
      wb_count_q     <= 2'd0;
      flt_released_q <= 1'b0;
    end else begin
      state_q <= state_next;

      if (issue) begin
        flt_released_q <= 1'b0;
      end else if (flt_done_release) begin
        flt_released_q <= 1'b1;
      end

      if (take && !ready_killed && !ready_header_only) begin
        tctx_q        <= start_tctx;
        anchor_held_q <= 1'b1;
        seq_held_q    <= 1'b1;
      end
      if (anchor_release_valid && !drop_ready) begin
        anchor_held_q <= 1'b0;
      end
      if (seq_release_valid && !drop_ready) begin
        seq_held_q <= 1'b0;
      end

      // unit handshakes
      cmd_valid_q <= cmd_valid_q & ~cmd_fire;
      if (issue) begin
        cmd_valid_q <= issue_units;
        xcmd_q      <= {issue_status, issue_tctx, issue_op};
        got_q       <= 4'd0;
      end else begin
        got_q <= got_now;
      end

      // IR halves are held from the start of Execute to the writeback done
      if (take && !ready_killed) begin
        ir_busy_q[ready_parity] <= 1'b1;
      end
      if (ending) begin
        ir_busy_q[parity] <= 1'b0;
      end
      if (flt_done_wb && (wb_count_q != 2'd0)) begin
        ir_busy_q[wb_parity_q[0]] <= 1'b0;
      end

      // writebacks in flight, oldest in bit 0
      if (wb_issue && flt_done_wb) begin
        if (wb_count_q == 2'd1) begin
          wb_parity_q[0] <= issue_tctx[HSL_TCTX_PARITY_BIT];
        end else begin
          wb_parity_q[0] <= wb_parity_q[1];
          wb_parity_q[1] <= issue_tctx[HSL_TCTX_PARITY_BIT];
        end
      end else if (wb_issue) begin
        wb_parity_q[wb_count_q[0]] <= issue_tctx[HSL_TCTX_PARITY_BIT];
        wb_count_q <= wb_count_q + 2'd1;
      end else if (flt_done_wb && (wb_count_q != 2'd0)) begin
        wb_parity_q[0] <= wb_parity_q[1];
        wb_count_q     <= wb_count_q - 2'd1;
      end
    end
  end

  assign seq_xcmd = xcmd_q;
  assign seq_pea_cmd_valid = cmd_valid_q[UNIT_PEA];
  assign seq_gpf_cmd_valid = cmd_valid_q[UNIT_GPF];
  assign seq_flt_cmd_valid = cmd_valid_q[UNIT_FLT];
  assign seq_tbk_cmd_valid = cmd_valid_q[UNIT_TBK];
  assign active_topo_base = tctx_q[HSL_TCTX_TOPO_BASE_LSB+:HSL_GLB_ADDR_W];

  // STALLS
  // The array waits on the path finder after its own LC done, and any other
  // drained cycle with work in flight is a dependency between modes.
  assign stall_gpf_wait = (state_q == ST_LC_WAIT) && got_now[UNIT_PEA] && !got_now[UNIT_GPF];
  assign stall_mode = (gap_q >= 2'd2) && !any_req && !pending && !stall_gpf_wait &&
      ((state_q != ST_IDLE) || ready_valid || load_busy);

endmodule

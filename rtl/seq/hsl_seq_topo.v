// Topology halves, their tags, the next-bin prefetch and the half swap.
module hsl_seq_topo #(
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
    cmd_job_ctx,
    order_slots,
    order_count,
    job_kill,
    cmd_seq_abort,
    job_split_change,
    job_done_valid,
    job_done_slot,
    pf_busy,
    topo_ready,
    pf_fail_valid,
    pf_fail_slot,
    pf_fail_resp,
    pf_fail_format,
    seq_dma_pf_req_valid,
    dma_seq_pf_req_ready,
    seq_dma_pf_req,
    pf_done_valid,
    pf_done,
    fill_valid,
    fill_addr,
    fill_magic,
    exec_slot,
    exec_topo_ready,
    exec_topo_half,
    exec_topo_base,
    exec_start,
    seq_gpf_swap,
    topo_changed
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;

  // JOB STATE
  input wire [HSL_NUM_SLOTS*HSL_SLOT_W-1:0] order_slots;
  input wire [HSL_SLOT_W-1:0] order_count;
  input wire [HSL_NUM_SLOTS-1:0] job_kill;
  input wire [HSL_NUM_SLOTS-1:0] cmd_seq_abort;
  input wire [HSL_NUM_SLOTS-1:0] job_split_change;
  input wire job_done_valid;
  input wire [HSL_SLOT_W-1:0] job_done_slot;
  output wire [HSL_NUM_SLOTS-1:0] pf_busy;
  output wire [HSL_NUM_SLOTS-1:0] topo_ready;
  output wire pf_fail_valid;
  output wire [HSL_SLOT_W-1:0] pf_fail_slot;
  output wire [HSL_AXI_RESP_W-1:0] pf_fail_resp;
  output wire pf_fail_format;

  // PREFETCH REQUESTS
  output wire seq_dma_pf_req_valid;
  input wire dma_seq_pf_req_ready;
  output wire [HSL_DREQ_W-1:0] seq_dma_pf_req;
  input wire pf_done_valid;
  input wire [HSL_DDONE_W-1:0] pf_done;

  // BUFFER FILL WRITES
  input wire fill_valid;
  input wire [HSL_GLB_ADDR_W-1:0] fill_addr;
  input wire [HSL_BH_FIELD_W-1:0] fill_magic;

  // EXECUTE START
  input wire [HSL_SLOT_W-1:0] exec_slot;
  output wire exec_topo_ready;
  output wire exec_topo_half;
  output wire [HSL_GLB_ADDR_W-1:0] exec_topo_base;
  input wire exec_start;
  output wire seq_gpf_swap;
  output wire topo_changed;

  localparam integer SPLIT_W = 4 * HSL_JD_BANKS_W;
  localparam integer TAG_W = HSL_ADDR_W + HSL_JD_BIN_SIZE_W + HSL_JD_BIN_GEN_W + SPLIT_W;
  localparam integer SLOT_SPACE = 1 << HSL_SLOT_W;
  localparam integer SLOT_PAD = SLOT_SPACE - HSL_NUM_SLOTS;

  genvar h;
  genvar s;

  // PADDED JOB CONTEXTS
  // Reads indexed by a slot go through copies padded to four entries, so the
  // unused slot code reads zero instead of past the end of the array.
  wire [SLOT_SPACE*HSL_JCTX_W-1:0] job_ctx_pad;

  assign job_ctx_pad = {{(SLOT_PAD * HSL_JCTX_W) {1'b0}}, cmd_job_ctx};

  // JOB IMAGE TAGS
  wire [TAG_W-1:0] job_tag[0:SLOT_SPACE-1];

  generate
    for (s = 0; s < SLOT_SPACE; s = s + 1) begin : g_job_tag
      assign job_tag[s] = {
        job_ctx_pad[s*HSL_JCTX_W+HSL_JD_ANCHOR_BANKS_LSB+:SPLIT_W],
        job_ctx_pad[s*HSL_JCTX_W+HSL_JD_BIN_GEN_LSB+:HSL_JD_BIN_GEN_W],
        job_ctx_pad[s*HSL_JCTX_W+HSL_JD_BIN_SIZE_LSB+:HSL_JD_BIN_SIZE_W],
        job_ctx_pad[s*HSL_JCTX_W+HSL_JD_BIN_ADDR_LSB+:HSL_ADDR_W]
      };
    end
  endgenerate

  // HALF STATE
  reg  [        TAG_W-1:0] tag_q            [              0:1];
  reg  [              1:0] valid_q;
  reg  [              1:0] loading_q;
  reg  [   HSL_SLOT_W-1:0] loader_q         [              0:1];
  reg  [              1:0] owner_valid_q;
  reg  [   HSL_SLOT_W-1:0] owner_q          [              0:1];
  reg                      active_q;
  reg                      active_valid_q;

  // JOB ASSIGNMENT
  reg  [HSL_NUM_SLOTS-1:0] assigned_q;
  reg  [HSL_NUM_SLOTS-1:0] job_half_q;

  wire [   HSL_SLOT_W-1:0] order            [0:HSL_NUM_SLOTS-1];
  wire [HSL_NUM_SLOTS-1:0] order_valid;

  // padded per-slot bits
  wire [   SLOT_SPACE-1:0] assigned_pad;
  wire [   SLOT_SPACE-1:0] job_half_pad;
  wire [   SLOT_SPACE-1:0] kill_pad;
  wire [   SLOT_SPACE-1:0] split_change_pad;
  wire [   SLOT_SPACE-1:0] abort_pad;

  assign assigned_pad = {{SLOT_PAD{1'b0}}, assigned_q};
  assign job_half_pad = {{SLOT_PAD{1'b0}}, job_half_q};
  assign kill_pad = {{SLOT_PAD{1'b0}}, job_kill};
  assign split_change_pad = {{SLOT_PAD{1'b0}}, job_split_change};
  assign abort_pad = {{SLOT_PAD{1'b0}}, cmd_seq_abort};

  generate
    for (s = 0; s < HSL_NUM_SLOTS; s = s + 1) begin : g_order
      assign order[s] = order_slots[s*HSL_SLOT_W+:HSL_SLOT_W];
      assign order_valid[s] = (order_count > s);
    end
  endgenerate

  // the oldest job without a half
  wire                  cand_valid;
  wire [HSL_SLOT_W-1:0] cand_slot;
  wire                  cand_is_head;

  assign cand_valid = (order_valid[0] && !assigned_pad[order[0]]) ||
      (order_valid[1] && !assigned_pad[order[1]]) || (order_valid[2] && !assigned_pad[order[2]]);
  assign cand_slot = (order_valid[0] && !assigned_pad[order[0]]) ? order[0] :
      (order_valid[1] && !assigned_pad[order[1]]) ? order[1] : order[2];
  assign cand_is_head = (cand_slot == order[0]);

  wire [1:0] cand_match;
  wire [1:0] half_free;
  wire       cand_barrier;
  wire       cand_fresh;

  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      assign cand_match[h] = (valid_q[h] || loading_q[h]) && (tag_q[h] == job_tag[cand_slot]);
      assign half_free[h]  = !loading_q[h] && !owner_valid_q[h];
    end
  endgenerate

  assign cand_barrier = split_change_pad[cand_slot];
  assign cand_fresh   = cand_barrier && cand_is_head;

  // PREFETCH CONTROL
  reg                   req_valid_q;
  reg  [HSL_DREQ_W-1:0] req_q;
  reg                   pf_active_q;
  reg                   pf_half_q;

  wire                  req_fire;
  wire                  cand_leaving;
  wire                  assign_match;
  wire                  assign_load;
  wire                  load_half;
  wire                  load_start;
  wire                  load_slot_is_cand;
  wire [HSL_SLOT_W-1:0] load_slot;
  wire                  load_target;
  wire                  cand_target;

  // A job of a new split reuses nothing, and it is only considered once it
  // is the oldest job, so the previous job's writeback has finished.
  assign cand_leaving = job_done_valid && (job_done_slot == cand_slot);
  assign assign_match = cand_valid && !cand_leaving && !kill_pad[cand_slot] && !cand_barrier &&
      (cand_match != 2'b00);
  assign load_half = half_free[!active_q] ? !active_q : active_q;
  assign assign_load = cand_valid && !cand_leaving && !kill_pad[cand_slot] && !pf_active_q &&
      (cand_fresh || (!cand_barrier && (cand_match == 2'b00))) &&
      (cand_fresh || (half_free != 2'b00));

  // RELOAD OF AN OWNER WHOSE HALF WAS LEFT INVALID
  reg [HSL_NUM_SLOTS-1:0] reload_need;
  integer j;

  always @(*) begin
    for (j = 0; j < HSL_NUM_SLOTS; j = j + 1) begin
      reload_need[j] = assigned_q[j] && !job_kill[j] &&
          owner_valid_q[job_half_q[j]] && (owner_q[job_half_q[j]] == j[HSL_SLOT_W-1:0]) &&
          !valid_q[job_half_q[j]] && !loading_q[job_half_q[j]];
    end
  end

  wire                  reload_valid;
  wire [HSL_SLOT_W-1:0] reload_slot;

  assign reload_valid = (reload_need != {HSL_NUM_SLOTS{1'b0}}) && !pf_active_q;
  assign reload_slot = reload_need[0] ? 2'd0 : reload_need[1] ? 2'd1 : 2'd2;

  assign load_start = reload_valid || assign_load;
  assign load_slot_is_cand = !reload_valid;
  assign load_slot = reload_valid ? reload_slot : cand_slot;
  assign cand_target = cand_fresh ? !active_q : load_half;
  assign load_target = reload_valid ? job_half_pad[reload_slot] : cand_target;

  wire [1:0] taking_half;

  assign taking_half[0] = (assign_match && !cand_match[1]) ||
      (!assign_match && load_start && !load_target);
  assign taking_half[1] = (assign_match && cand_match[1]) ||
      (!assign_match && load_start && load_target);

  // TARGET ADDRESS
  wire [HSL_GLB_ADDR_W-1:0] load_base;
  wire [HSL_GLB_ADDR_W-1:0] exec_base;

  // The image base of a reload is formed for every slot and picked at the
  // end, so an abort that changes the pick of the reload only steers a
  // select. The new job's base does not depend on an abort.
  wire [HSL_GLB_ADDR_W-1:0] reload_base[0:SLOT_SPACE-1];
  wire [HSL_GLB_ADDR_W-1:0] cand_base;

  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (s = 0; s < SLOT_SPACE; s = s + 1) begin : g_reload_map
      hsl_glb_map #(
          .GLB_ROW_W(GLB_ROW_W)
      ) u_reload_map (
          .anchor_banks(job_ctx_pad[s*HSL_JCTX_W+HSL_JD_ANCHOR_BANKS_LSB+:HSL_JD_BANKS_W]),
          .ir_banks    (job_ctx_pad[s*HSL_JCTX_W+HSL_JD_IR_BANKS_LSB+:HSL_JD_BANKS_W]),
          .seq_banks   (job_ctx_pad[s*HSL_JCTX_W+HSL_JD_SEQ_BANKS_LSB+:HSL_JD_BANKS_W]),
          .topo_banks  (job_ctx_pad[s*HSL_JCTX_W+HSL_JD_TOPO_BANKS_LSB+:HSL_JD_BANKS_W]),
          .half        (job_half_pad[s]),
          .anchor_base (),
          .anchor_words(),
          .ir_base     (),
          .ir_words    (),
          .seq_base    (),
          .seq_words   (),
          .topo_base   (reload_base[s]),
          .topo_words  (),
          .split_error ()
      );
    end
  endgenerate

  hsl_glb_map #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_load_map (
      .anchor_banks(job_ctx_pad[cand_slot*HSL_JCTX_W+HSL_JD_ANCHOR_BANKS_LSB+:HSL_JD_BANKS_W]),
      .ir_banks    (job_ctx_pad[cand_slot*HSL_JCTX_W+HSL_JD_IR_BANKS_LSB+:HSL_JD_BANKS_W]),
      .seq_banks   (job_ctx_pad[cand_slot*HSL_JCTX_W+HSL_JD_SEQ_BANKS_LSB+:HSL_JD_BANKS_W]),
      .topo_banks  (job_ctx_pad[cand_slot*HSL_JCTX_W+HSL_JD_TOPO_BANKS_LSB+:HSL_JD_BANKS_W]),
      .half        (cand_target),
      .anchor_base (),
      .anchor_words(),
      .ir_base     (),
      .ir_words    (),
      .seq_base    (),
      .seq_words   (),
      .topo_base   (cand_base),
      .topo_words  (),
      .split_error ()
  );

  assign load_base = reload_valid ? reload_base[reload_slot] : cand_base;

  hsl_glb_map #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_exec_map (
      .anchor_banks(job_ctx_pad[exec_slot*HSL_JCTX_W+HSL_JD_ANCHOR_BANKS_LSB+:HSL_JD_BANKS_W]),
      .ir_banks    (job_ctx_pad[exec_slot*HSL_JCTX_W+HSL_JD_IR_BANKS_LSB+:HSL_JD_BANKS_W]),
      .seq_banks   (job_ctx_pad[exec_slot*HSL_JCTX_W+HSL_JD_SEQ_BANKS_LSB+:HSL_JD_BANKS_W]),
      .topo_banks  (job_ctx_pad[exec_slot*HSL_JCTX_W+HSL_JD_TOPO_BANKS_LSB+:HSL_JD_BANKS_W]),
      .half        (job_half_pad[exec_slot]),
      .anchor_base (),
      .anchor_words(),
      .ir_base     (),
      .ir_words    (),
      .seq_base    (),
      .seq_words   (),
      .topo_base   (exec_base),
      .topo_words  (),
      .split_error ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign req_fire = req_valid_q && dma_seq_pf_req_ready;

  // IMAGE HEADER CHECK
  // The header word is seen on its way into the buffer. The fill is sampled
  // first and matched a cycle later, because the grant comes late in the
  // cycle. The completion of a one-word image can arrive in that cycle, so
  // the match is also taken straight from the sampled fill.
  reg                       fill_valid_q;
  reg  [HSL_GLB_ADDR_W-1:0] fill_addr_q;
  reg                       fill_magic_ok_q;
  reg                       header_seen_q;
  reg                       header_ok_q;
  wire                      header_hit;
  wire                      header_ok;

  assign header_hit = fill_valid_q && pf_active_q && !header_seen_q &&
      (fill_addr_q == req_q[HSL_DREQ_GLB_LSB+:HSL_GLB_ADDR_W]);
  assign header_ok = header_hit ? fill_magic_ok_q : (header_seen_q && header_ok_q);

  wire done_ok;
  wire done_error;
  wire done_format;

  assign done_ok = pf_done_valid && !pf_done[HSL_DDONE_RESP_LSB+1] && header_ok;
  assign done_error = pf_done_valid && pf_done[HSL_DDONE_RESP_LSB+1];
  assign done_format = pf_done_valid && !pf_done[HSL_DDONE_RESP_LSB+1] && !header_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q[0]       <= {TAG_W{1'b0}};
      tag_q[1]       <= {TAG_W{1'b0}};
      valid_q        <= 2'b00;
      loading_q      <= 2'b00;
      loader_q[0]    <= {HSL_SLOT_W{1'b0}};
      loader_q[1]    <= {HSL_SLOT_W{1'b0}};
      owner_valid_q  <= 2'b00;
      owner_q[0]     <= {HSL_SLOT_W{1'b0}};
      owner_q[1]     <= {HSL_SLOT_W{1'b0}};
      active_q       <= 1'b0;
      active_valid_q <= 1'b0;
      assigned_q     <= {HSL_NUM_SLOTS{1'b0}};
      job_half_q     <= {HSL_NUM_SLOTS{1'b0}};
      req_valid_q    <= 1'b0;
      req_q          <= {HSL_DREQ_W{1'b0}};
      pf_active_q    <= 1'b0;
      pf_half_q      <= 1'b0;
    end else begin
      // killed jobs need no half
      if (cand_valid && kill_pad[cand_slot]) begin
        assigned_q[cand_slot] <= 1'b1;
      end

      if (assign_match) begin
        assigned_q[cand_slot] <= 1'b1;
        job_half_q[cand_slot] <= cand_match[1];
        owner_valid_q[cand_match[1]] <= 1'b1;
        owner_q[cand_match[1]] <= cand_slot;
      end else if (load_start) begin
        if (load_slot_is_cand) begin
          assigned_q[load_slot] <= 1'b1;
          job_half_q[load_slot] <= load_target;
        end
        if (cand_fresh && load_slot_is_cand) begin
          valid_q <= 2'b00;
        end
        valid_q[load_target]       <= 1'b0;
        loading_q[load_target]     <= 1'b1;
        loader_q[load_target]      <= load_slot;
        owner_valid_q[load_target] <= 1'b1;
        owner_q[load_target]       <= load_slot;
        tag_q[load_target]         <= job_tag[load_slot];
        if (active_q == load_target) begin
          active_valid_q <= 1'b0;
        end
        pf_active_q <= 1'b1;
        pf_half_q <= load_target;
        req_valid_q <= 1'b1;
        req_q <= {
          load_base,
          {3'd0, load_target},
          load_slot,
          HSL_CLASS_TOPOLOGY,
          job_ctx_pad[load_slot*HSL_JCTX_W+HSL_JD_BIN_SIZE_LSB+:HSL_DREQ_BYTES_W],
          job_ctx_pad[load_slot*HSL_JCTX_W+HSL_JD_BIN_ADDR_LSB+:HSL_ADDR_W]
        };
      end

      if (req_fire) begin
        req_valid_q <= 1'b0;
      end

      // The tag turns valid only when every beat came back OKAY and the
      // loading job was not aborted meanwhile.
      if (pf_done_valid) begin
        pf_active_q <= 1'b0;
        loading_q[pf_half_q] <= 1'b0;
        valid_q[pf_half_q] <= done_ok && !abort_pad[loader_q[pf_half_q]];
      end

      if (exec_start && (!active_valid_q || (active_q != job_half_pad[exec_slot]))) begin
        active_q       <= job_half_pad[exec_slot];
        active_valid_q <= 1'b1;
      end

      // a finished job gives up its half
      if (job_done_valid) begin
        assigned_q[job_done_slot] <= 1'b0;
        if (owner_valid_q[0] && (owner_q[0] == job_done_slot) && !taking_half[0]) begin
          owner_valid_q[0] <= 1'b0;
        end
        if (owner_valid_q[1] && (owner_q[1] == job_done_slot) && !taking_half[1]) begin
          owner_valid_q[1] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q    <= 1'b0;
      fill_addr_q     <= {HSL_GLB_ADDR_W{1'b0}};
      fill_magic_ok_q <= 1'b0;
      header_seen_q   <= 1'b0;
      header_ok_q     <= 1'b0;
    end else begin
      fill_valid_q <= fill_valid;
      if (fill_valid) begin
        fill_addr_q     <= fill_addr;
        fill_magic_ok_q <= (fill_magic == HSL_BIN_MAGIC);
      end

      if (load_start || pf_done_valid) begin
        header_seen_q <= 1'b0;
        header_ok_q   <= 1'b0;
      end else if (header_hit) begin
        header_seen_q <= 1'b1;
        header_ok_q   <= fill_magic_ok_q;
      end
    end
  end

  assign seq_dma_pf_req_valid = req_valid_q;
  assign seq_dma_pf_req = req_q;

  generate
    for (s = 0; s < HSL_NUM_SLOTS; s = s + 1) begin : g_busy
      assign pf_busy[s] = pf_active_q && (loader_q[pf_half_q] == s);
    end
  endgenerate

  assign pf_fail_valid  = done_error || done_format;
  assign pf_fail_slot   = loader_q[pf_half_q];
  assign pf_fail_resp   = pf_done[HSL_DDONE_RESP_LSB+:2];
  assign pf_fail_format = done_format;

  // A job's tiles report only once its image is in, so that a job whose
  // image fails reports none.
  generate
    for (s = 0; s < HSL_NUM_SLOTS; s = s + 1) begin : g_ready
      assign topo_ready[s] = assigned_q[s] && valid_q[job_half_q[s]] && !loading_q[job_half_q[s]];
    end
  endgenerate

  // EXECUTE VIEW
  assign exec_topo_ready = assigned_pad[exec_slot] && valid_q[job_half_pad[exec_slot]] &&
      !loading_q[job_half_pad[exec_slot]];
  assign exec_topo_half = job_half_pad[exec_slot];
  assign exec_topo_base = exec_base;
  assign seq_gpf_swap = exec_start && (!active_valid_q || (active_q != job_half_pad[exec_slot]));
  assign topo_changed = pf_done_valid;

endmodule

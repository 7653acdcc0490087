// Jobs, tiles, topology reuse, aborts, resets and row feeding through hsl_seq against models.
`timescale 1ns / 1ps

interface hsl_seq_if #(
    parameter int ROWS = 4
) (
    input logic clk
);
  logic            rst_n;
  logic [  1583:0] cmd_job_ctx;
  logic [     2:0] cmd_job_live;
  logic            cmd_seq_job_valid;
  logic            seq_cmd_job_ready;
  logic [     1:0] cmd_seq_job_slot;
  logic [     2:0] cmd_seq_abort;
  logic            seq_cmd_tile_valid;
  logic            cmd_seq_tile_ready;
  logic [    69:0] seq_cmd_tile;
  logic            seq_cmd_job_valid;
  logic            cmd_seq_job_done_ready;
  logic [    21:0] seq_cmd_job;
  logic            seq_dma_td_req_valid;
  logic            dma_seq_td_req_ready;
  logic [    89:0] seq_dma_td_req;
  logic            dma_seq_td_valid;
  logic            seq_dma_td_ready;
  logic [   255:0] dma_rd_data;
  logic [     1:0] dma_rd_resp;
  logic            dma_rd_last;
  logic [     3:0] dma_rd_tag;
  logic            seq_dma_load_req_valid;
  logic            dma_seq_load_req_ready;
  logic [    89:0] seq_dma_load_req;
  logic            seq_dma_pf_req_valid;
  logic            dma_seq_pf_req_ready;
  logic [    89:0] seq_dma_pf_req;
  logic [     1:0] dma_seq_done_valid;
  logic [     1:0] seq_dma_done_ready;
  logic [    11:0] dma_rd_done;
  logic            glb_fill_valid;
  logic [    15:0] glb_fill_addr;
  logic [    31:0] glb_fill_magic;
  logic            glb_query_req;
  logic            glb_query_we;
  logic [    15:0] glb_query_addr;
  logic [   255:0] glb_query_wdata;
  logic            glb_query_gnt;
  logic            glb_query_rvalid;
  logic [   255:0] glb_query_rdata;
  logic            glb_path_req;
  logic            glb_path_we;
  logic [    15:0] glb_path_addr;
  logic [   255:0] glb_path_wdata;
  logic            glb_path_gnt;
  logic            glb_path_rvalid;
  logic [   255:0] glb_path_rdata;
  logic [   251:0] seq_xcmd;
  logic            seq_pea_cmd_valid;
  logic            pea_seq_cmd_ready;
  logic            pea_seq_done_valid;
  logic            seq_pea_done_ready;
  logic [     2:0] pea_seq_done_op;
  logic [     1:0] seq_pea_mode;
  logic            seq_gpf_cmd_valid;
  logic            gpf_seq_cmd_ready;
  logic            gpf_seq_done_valid;
  logic            seq_gpf_done_ready;
  logic            seq_gpf_swap;
  logic            seq_flt_cmd_valid;
  logic            flt_seq_cmd_ready;
  logic            flt_seq_done_valid;
  logic            seq_flt_done_ready;
  logic [     2:0] flt_seq_done_op;
  logic            seq_tbk_cmd_valid;
  logic            tbk_seq_cmd_ready;
  logic            tbk_seq_done_valid;
  logic            seq_tbk_done_ready;
  logic            flt_seq_item_valid;
  logic            seq_flt_item_ready;
  logic [   159:0] flt_seq_item;
  logic [ROWS-1:0] seq_pea_item_valid;
  logic [ROWS-1:0] pea_seq_item_ready;
  logic [   159:0] seq_pea_item;
  logic [ROWS-1:0] seq_pea_sbuf_we;
  logic            seq_pea_sbuf_path;
  logic            seq_pea_sbuf_slot;
  logic [     3:0] seq_pea_sbuf_addr;
  logic [   255:0] seq_pea_sbuf_data;
  logic [ROWS-1:0] pea_seq_row_busy;
  logic            flt_seq_tile_valid;
  logic            seq_flt_tile_ready;
  logic [    69:0] flt_seq_tile;
  logic [     5:0] seq_prf_stall;
  logic            seq_prf_issue;
  logic [     1:0] seq_prf_issue_mode;
  logic            seq_prf_tile_done;
endinterface

// Formats and codes used by the models, typed from the interface specification.
package seq_tb_pkg;
  localparam int JCTX_W = 528;
  localparam int OP_LC = 0, OP_GC = 1, OP_EDIT = 2, OP_ALIGN = 3, OP_WB = 4, OP_RELEASE = 5;
  localparam int MODE_IDLE = 3;
  localparam int REC_OK = 0, REC_CAPACITY = 1, REC_BUS_ERROR = 3, REC_TRUNCATED = 5;
  localparam int REC_BAD_TILE = 7;
  localparam int JOB_OK = 0, JOB_TILE_ERRORS = 1, JOB_BUS_ERROR = 3, JOB_ABORTED = 4;
  localparam int JOB_BAD_DESC = 8;
  localparam int CLASS_TILE_DESC = 2, CLASS_ANCHOR = 3, CLASS_QUERY = 4, CLASS_TOPOLOGY = 5;
  localparam int CLASS_RECORD = 6;
  localparam int ERR_RD_SLVERR = 'h10, ERR_RD_DECERR = 'h11, ERR_BIN_FORMAT = 'h07;
  localparam int ERR_TRUNCATED = 'h22;
  localparam int BIN_MAGIC = 'h424C_5348;
  // load error of a header-only tile, over the topology base of its tile context
  localparam int XCMD_LOAD_CODE_LSB = 3 + 223, XCMD_LOAD_CLASS_LSB = 3 + 231;
  localparam int MAX_BASES = 2048;
  // buffer banks of the split, and the two kinds of half a load writes
  localparam int BANK_ANCHOR = 0, BANK_IR = 1, BANK_SEQ = 2, BANK_TOPOLOGY = 3;
  localparam int KIND_ANCHOR = 0, KIND_QUERY = 1;

  // One tile of a job as the host wrote it.
  class tile_spec;
    int index;
    int anchors;
    longint query_len;
    longint anchor_addr;
    longint query_addr;
    bit desc_error;
    bit load_error;
    int load_error_class;  // the load that fails, ANCHOR or QUERY
    bit load_decerr;
    int expect_status;
    int record_status;  // seen in the WRITEBACK operation, -1 when none
    int record_code;
    int record_class;
    int capacity;  // 32 B units
    int ops[$];
    bit result_seen;
    int result_status;
    int result_code;
    int result_class;
    longint result_bytes;
    int result_cycle;
    // half ownership as seen at the ports
    int loads_out;  // loads taken whose done has not come
    bit load_failed;
    bit taken;  // Execute issued a command of it
    int ops_open;  // LC, EDIT, GC and ALIGN commands not yet answered
    bit lc_done;  // the array answered LC
    bit align_issued;
    bit flt_aligned;  // the filter answered ALIGN
    bit tbk_answered;  // traceback answered ALIGN or RELEASE
    bit ended;  // writeback issued
    int loads_taken;
  endclass

  class job_spec;
    int id;
    int slot;
    longint tag;
    longint bin_addr;
    longint bin_size;
    longint bin_gen;
    longint table_addr;
    int banks[4];
    bit pf_error;
    bit bad_magic;
    bit abort;
    bit abort_on_prefetch;
    bit abort_on_load;
    int abort_after_ops;
    int expect_status;
    int expect_code;  // -1 when not checked
    int expect_class;
    tile_spec tiles[$];
    int prefetches;
    int loads_seen;
    bit done;
    bit abandoned;  // live at a reset, so never completes
    int done_cycle;
    int first_request_cycle;
    bit abort_seen;  // cmd_seq_abort of its slot was high
    bit image_failed;  // its image came back with an error or a bad magic
  endclass

  function automatic int bank_of_kind(int kind);
    return (kind == KIND_ANCHOR) ? BANK_ANCHOR : BANK_SEQ;
  endfunction

  // Independent word-address map of a job's split.
  function automatic int half_base(int banks[4], int which, int half, int row_w);
    int bank;
    bank = 0;
    for (int k = 0; k < which; k++) bank += 2 * banks[k];
    bank += half * banks[which];
    return bank << row_w;
  endfunction
endpackage

module tb_hsl_seq #(
    parameter int ROWS      = 4,
    parameter int GLB_ROW_W = 8
);
  import seq_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int GLB_RD_LAT = 5;  // buffer grant to read data
  localparam int WAIT_WINDOW = 40;  // cycles from a give-back to a load that waited for it
  localparam longint BANK_BYTES = 64'd32 << GLB_ROW_W;

  logic clk = 1'b0;
  logic dut_clk;
  always #5 clk = ~clk;

  // The design is clocked a little after the models sample, so the models
  // always see the values before the edge.
  assign #1 dut_clk = clk;

  hsl_seq_if #(ROWS) vif (.clk(clk));

  hsl_seq #(
      .ROWS     (ROWS),
      .GLB_ROW_W(GLB_ROW_W)
  ) dut (
      .clk                   (dut_clk),
      .rst_n                 (vif.rst_n),
      .cmd_job_ctx           (vif.cmd_job_ctx),
      .cmd_job_live          (vif.cmd_job_live),
      .cmd_seq_job_valid     (vif.cmd_seq_job_valid),
      .seq_cmd_job_ready     (vif.seq_cmd_job_ready),
      .cmd_seq_job_slot      (vif.cmd_seq_job_slot),
      .cmd_seq_abort         (vif.cmd_seq_abort),
      .seq_cmd_tile_valid    (vif.seq_cmd_tile_valid),
      .cmd_seq_tile_ready    (vif.cmd_seq_tile_ready),
      .seq_cmd_tile          (vif.seq_cmd_tile),
      .seq_cmd_job_valid     (vif.seq_cmd_job_valid),
      .cmd_seq_job_done_ready(vif.cmd_seq_job_done_ready),
      .seq_cmd_job           (vif.seq_cmd_job),
      .seq_dma_td_req_valid  (vif.seq_dma_td_req_valid),
      .dma_seq_td_req_ready  (vif.dma_seq_td_req_ready),
      .seq_dma_td_req        (vif.seq_dma_td_req),
      .dma_seq_td_valid      (vif.dma_seq_td_valid),
      .seq_dma_td_ready      (vif.seq_dma_td_ready),
      .dma_rd_data           (vif.dma_rd_data),
      .dma_rd_resp           (vif.dma_rd_resp),
      .dma_rd_last           (vif.dma_rd_last),
      .dma_rd_tag            (vif.dma_rd_tag),
      .seq_dma_load_req_valid(vif.seq_dma_load_req_valid),
      .dma_seq_load_req_ready(vif.dma_seq_load_req_ready),
      .seq_dma_load_req      (vif.seq_dma_load_req),
      .seq_dma_pf_req_valid  (vif.seq_dma_pf_req_valid),
      .dma_seq_pf_req_ready  (vif.dma_seq_pf_req_ready),
      .seq_dma_pf_req        (vif.seq_dma_pf_req),
      .dma_seq_done_valid    (vif.dma_seq_done_valid),
      .seq_dma_done_ready    (vif.seq_dma_done_ready),
      .dma_rd_done           (vif.dma_rd_done),
      .glb_fill_valid        (vif.glb_fill_valid),
      .glb_fill_addr         (vif.glb_fill_addr),
      .glb_fill_magic        (vif.glb_fill_magic),
      .glb_query_req         (vif.glb_query_req),
      .glb_query_we          (vif.glb_query_we),
      .glb_query_addr        (vif.glb_query_addr),
      .glb_query_wdata       (vif.glb_query_wdata),
      .glb_query_gnt         (vif.glb_query_gnt),
      .glb_query_rvalid      (vif.glb_query_rvalid),
      .glb_query_rdata       (vif.glb_query_rdata),
      .glb_path_req          (vif.glb_path_req),
      .glb_path_we           (vif.glb_path_we),
      .glb_path_addr         (vif.glb_path_addr),
      .glb_path_wdata        (vif.glb_path_wdata),
      .glb_path_gnt          (vif.glb_path_gnt),
      .glb_path_rvalid       (vif.glb_path_rvalid),
      .glb_path_rdata        (vif.glb_path_rdata),
      .seq_xcmd              (vif.seq_xcmd),
      .seq_pea_cmd_valid     (vif.seq_pea_cmd_valid),
      .pea_seq_cmd_ready     (vif.pea_seq_cmd_ready),
      .pea_seq_done_valid    (vif.pea_seq_done_valid),
      .seq_pea_done_ready    (vif.seq_pea_done_ready),
      .pea_seq_done_op       (vif.pea_seq_done_op),
      .seq_pea_mode          (vif.seq_pea_mode),
      .seq_gpf_cmd_valid     (vif.seq_gpf_cmd_valid),
      .gpf_seq_cmd_ready     (vif.gpf_seq_cmd_ready),
      .gpf_seq_done_valid    (vif.gpf_seq_done_valid),
      .seq_gpf_done_ready    (vif.seq_gpf_done_ready),
      .seq_gpf_swap          (vif.seq_gpf_swap),
      .seq_flt_cmd_valid     (vif.seq_flt_cmd_valid),
      .flt_seq_cmd_ready     (vif.flt_seq_cmd_ready),
      .flt_seq_done_valid    (vif.flt_seq_done_valid),
      .seq_flt_done_ready    (vif.seq_flt_done_ready),
      .flt_seq_done_op       (vif.flt_seq_done_op),
      .seq_tbk_cmd_valid     (vif.seq_tbk_cmd_valid),
      .tbk_seq_cmd_ready     (vif.tbk_seq_cmd_ready),
      .tbk_seq_done_valid    (vif.tbk_seq_done_valid),
      .seq_tbk_done_ready    (vif.seq_tbk_done_ready),
      .flt_seq_item_valid    (vif.flt_seq_item_valid),
      .seq_flt_item_ready    (vif.seq_flt_item_ready),
      .flt_seq_item          (vif.flt_seq_item),
      .seq_pea_item_valid    (vif.seq_pea_item_valid),
      .pea_seq_item_ready    (vif.pea_seq_item_ready),
      .seq_pea_item          (vif.seq_pea_item),
      .seq_pea_sbuf_we       (vif.seq_pea_sbuf_we),
      .seq_pea_sbuf_path     (vif.seq_pea_sbuf_path),
      .seq_pea_sbuf_slot     (vif.seq_pea_sbuf_slot),
      .seq_pea_sbuf_addr     (vif.seq_pea_sbuf_addr),
      .seq_pea_sbuf_data     (vif.seq_pea_sbuf_data),
      .pea_seq_row_busy      (vif.pea_seq_row_busy),
      .flt_seq_tile_valid    (vif.flt_seq_tile_valid),
      .seq_flt_tile_ready    (vif.seq_flt_tile_ready),
      .flt_seq_tile          (vif.flt_seq_tile),
      .seq_prf_stall         (vif.seq_prf_stall),
      .seq_prf_issue         (vif.seq_prf_issue),
      .seq_prf_issue_mode    (vif.seq_prf_issue_mode),
      .seq_prf_tile_done     (vif.seq_prf_tile_done)
  );

  // ---------------------------------------------------------------------
  // Behavioural models as classes sharing one environment.
  // ---------------------------------------------------------------------

  // Host memory and the global buffer, both in 32 B words.
  class memory_model;
    logic [255:0] host[longint];
    logic [255:0] glb[int];
    bit error_word[longint];
    bit decerr_word[longint];

    function logic [255:0] host_word(longint addr);
      if (host.exists(addr >> 5)) return host[addr>>5];
      return '0;
    endfunction

    function logic [255:0] glb_word(int addr);
      if (glb.exists(addr)) return glb[addr];
      return '0;
    endfunction

    function void fill_random(longint addr, int words);
      for (int k = 0; k < words; k++) begin
        logic [255:0] w;
        for (int b = 0; b < 8; b++) w[b*32+:32] = $urandom();
        host[(addr>>5)+k] = w;
      end
    endfunction

    // base n of a packed area starting at byte address addr
    function int host_base(longint addr, longint n);
      logic [255:0] w;
      w = host_word(addr + 32 * (n / 128));
      return int'(w[2*(n%128)+:2]);
    endfunction
  endclass

  // A pending DMA completion.
  class dma_done_item;
    int due;
    int client;
    logic [11:0] payload;
    longint addr;
    int words;
    int glb_addr;
    bit error;
    bit decerr;
    bit filled;
  endclass

  class dma_model;
    virtual hsl_seq_if #(ROWS) vif;
    memory_model mem;
    int now;
    int load_latency_min = 10;
    int load_latency_max = 80;
    int pf_latency_min = 40;
    int pf_latency_max = 200;
    int load_ready_hold = 0;  // cycles a load request waits before ready may rise
    int load_wait = 0;
    // descriptor beats
    longint td_addr_q[$];
    int td_due_q[$];
    bit td_last_q[$];
    dma_done_item dones[$];
    int load_requests;
    int pf_requests;
    bit td_fire;
    bit done_fire;

    function new(virtual hsl_seq_if #(ROWS) vif, memory_model mem);
      this.vif = vif;
      this.mem = mem;
    endfunction

    function void sample (int cycle);
      now = cycle;
      td_fire = vif.dma_seq_td_valid && vif.seq_dma_td_ready;
      done_fire = (vif.dma_seq_done_valid != 0);
      if (td_fire) begin
        void'(td_addr_q.pop_front());
        void'(td_due_q.pop_front());
        void'(td_last_q.pop_front());
      end
      if (done_fire) void'(dones.pop_front());
      if (vif.seq_dma_td_req_valid && vif.dma_seq_td_req_ready) begin
        longint addr = vif.seq_dma_td_req[39:0];
        int beats = int'(vif.seq_dma_td_req[63:40]) / 32;
        int due = now + $urandom_range(30, 4);
        for (int k = 0; k < beats; k++) begin
          td_addr_q.push_back(addr + 32 * k);
          td_due_q.push_back(due + k);
          td_last_q.push_back(k == beats - 1);
        end
      end
      if (vif.seq_dma_load_req_valid && !vif.dma_seq_load_req_ready) load_wait++;
      if (vif.seq_dma_load_req_valid && vif.dma_seq_load_req_ready) begin
        load_wait = 0;
        load_requests++;
        add_done(0, vif.seq_dma_load_req, $urandom_range(load_latency_max, load_latency_min));
      end
      if (vif.seq_dma_pf_req_valid && vif.dma_seq_pf_req_ready) begin
        pf_requests++;
        add_done(1, vif.seq_dma_pf_req, $urandom_range(pf_latency_max, pf_latency_min));
      end
    endfunction

    // Transfers in flight are lost when the block is reset.
    function void flush();
      td_addr_q.delete();
      td_due_q.delete();
      td_last_q.delete();
      dones.delete();
      td_fire   = 1'b0;
      done_fire = 1'b0;
    endfunction

    function bit load_pending();
      foreach (dones[i]) if (dones[i].client == 0) return 1'b1;
      return 1'b0;
    endfunction

    // Fill data reaches the buffer before the completion, as through port 0.
    function void add_done(int client, logic [89:0] request, int latency);
      dma_done_item d = new();
      int last_due = now;
      d.client = client;
      d.addr = request[39:0];
      d.words = int'(request[63:40]) / 32;
      d.glb_addr = int'(request[89:74]);
      d.error = 1'b0;
      d.decerr = 1'b0;
      for (int k = 0; k < d.words; k++) begin
        if (mem.error_word.exists((d.addr >> 5) + k)) d.error = 1'b1;
        if (mem.decerr_word.exists((d.addr >> 5) + k)) d.decerr = 1'b1;
      end
      foreach (dones[i]) if (dones[i].due > last_due) last_due = dones[i].due;
      d.due = ((now + latency) > last_due) ? now + latency : last_due + 1;
      d.payload = {
        request[69:68], request[67:64], d.decerr ? 2'b11 : d.error ? 2'b10 : 2'b00, request[73:70]
      };
      dones.push_back(d);
    endfunction

    function void drive();
      vif.dma_seq_td_req_ready   = ($urandom_range(99) < 70);
      vif.dma_seq_load_req_ready = (load_wait >= load_ready_hold) && ($urandom_range(99) < 70);
      vif.dma_seq_pf_req_ready   = ($urandom_range(99) < 70);
      if (td_due_q.size() > 0 && td_due_q[0] <= now) begin
        vif.dma_seq_td_valid = 1'b1;
        vif.dma_rd_data = mem.host_word(td_addr_q[0]);
        vif.dma_rd_resp = mem.error_word.exists(td_addr_q[0] >> 5) ? 2'b10 : 2'b00;
        vif.dma_rd_last = td_last_q[0];
      end else begin
        vif.dma_seq_td_valid = 1'b0;
        vif.dma_rd_data = '0;
        vif.dma_rd_resp = 2'b00;
        vif.dma_rd_last = 1'b0;
      end
      vif.dma_rd_tag = '0;
      // The first fill word is shown on the fill port, and the completion
      // follows in the next cycle.
      vif.glb_fill_valid = 1'b0;
      vif.glb_fill_addr  = '0;
      vif.glb_fill_magic = '0;
      vif.dma_seq_done_valid = 2'b00;
      vif.dma_rd_done = '0;
      if (dones.size() > 0 && dones[0].due <= now) begin
        dma_done_item d = dones[0];
        if (!d.filled) begin
          logic [255:0] first = mem.host_word(d.addr);
          for (int k = 0; k < d.words; k++) mem.glb[d.glb_addr+k] = mem.host_word(d.addr + 32 * k);
          d.filled = 1'b1;
          vif.glb_fill_valid = 1'b1;
          vif.glb_fill_addr = 16'(d.glb_addr);
          vif.glb_fill_magic = first[31:0];
        end else begin
          vif.dma_seq_done_valid = (d.client == 0) ? 2'b01 : 2'b10;
          vif.dma_rd_done = d.payload;
        end
      end
    endfunction
  endclass

  // Grants and read data of feeder ports 4 and 5. A granted read takes its word at the
  // grant and returns it GLB_RD_LAT cycles later, whatever the feeder does meanwhile.
  // The model also keeps the tile that holds each anchor and query half and
  // fails a load that writes into a half another tile still holds.
  class glb_model;
    virtual hsl_seq_if #(ROWS) vif;
    memory_model mem;
    bit query_valid[GLB_RD_LAT];
    bit path_valid[GLB_RD_LAT];
    logic [255:0] query_word[GLB_RD_LAT];
    logic [255:0] path_word[GLB_RD_LAT];
    // half owners, [kind][half] with kind 0 the anchor bank and 1 the sequence bank
    job_spec owner_job[2][2];
    tile_spec owner_tile[2][2];
    int owner_base[2][2];
    int owner_words[2][2];
    int owner_since[2][2];
    int given_back[2][2];  // cycle of the last give-back, -1 when none
    int failures_shown;

    function new(virtual hsl_seq_if #(ROWS) vif, memory_model mem);
      this.vif = vif;
      this.mem = mem;
      flush();
    endfunction

    function void flush();
      foreach (query_valid[n]) begin
        query_valid[n] = 1'b0;
        path_valid[n]  = 1'b0;
        query_word[n]  = '0;
        path_word[n]   = '0;
      end
      for (int kind = 0; kind < 2; kind++) begin
        for (int h = 0; h < 2; h++) begin
          owner_job[kind][h]  = null;
          owner_tile[kind][h] = null;
          given_back[kind][h] = -1;
        end
      end
    endfunction

    // HALF OWNERSHIP
    function void claim(int kind, int half, job_spec job, tile_spec tile, int cycle);
      int bank = bank_of_kind(kind);
      if (owner_tile[kind][half] == tile) return;
      owner_job[kind][half] = job;
      owner_tile[kind][half] = tile;
      owner_base[kind][half] = half_base(job.banks, bank, half, GLB_ROW_W);
      owner_words[kind][half] = job.banks[bank] << GLB_ROW_W;
      owner_since[kind][half] = cycle;
    endfunction

    function void give_back(int kind, int half, int cycle);
      owner_job[kind][half] = null;
      owner_tile[kind][half] = null;
      given_back[kind][half] = cycle;
    endfunction

    // A load may write any word of its range from the cycle its request is
    // taken, so the whole range is checked then.
    function int check_write(int addr, int words, job_spec job, tile_spec tile, int cycle);
      int found = 0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int h = 0; h < 2; h++) begin
          int base = owner_base[kind][h];
          if (owner_tile[kind][h] == null || owner_tile[kind][h] == tile) continue;
          if (addr + words <= base || addr >= base + owner_words[kind][h]) continue;
          found++;
          if (failures_shown < 10) begin
            $display(
                "FAIL: cycle %0d: load of job %0d tile %0d writes buffer words %0h to %0h into %s half %0d (%0h to %0h), held by job %0d tile %0d since cycle %0d",
                cycle, job.id, tile.index, addr, addr + words - 1,
                (kind == KIND_ANCHOR) ? "anchor" : "query", h, base, base + owner_words[kind][h] - 1,
                owner_job[kind][h].id, owner_tile[kind][h].index, owner_since[kind][h]);
            failures_shown++;
          end
        end
      end
      return found;
    endfunction

    function void sample ();
      for (int n = GLB_RD_LAT - 1; n > 0; n--) begin
        query_valid[n] = query_valid[n-1];
        query_word[n]  = query_word[n-1];
        path_valid[n]  = path_valid[n-1];
        path_word[n]   = path_word[n-1];
      end
      query_valid[0] = vif.glb_query_req && vif.glb_query_gnt;
      path_valid[0]  = vif.glb_path_req && vif.glb_path_gnt;
      query_word[0]  = query_valid[0] ? mem.glb_word(int'(vif.glb_query_addr)) : '0;
      path_word[0]   = path_valid[0] ? mem.glb_word(int'(vif.glb_path_addr)) : '0;
    endfunction

    function void drive();
      vif.glb_query_rvalid = query_valid[GLB_RD_LAT-1];
      vif.glb_query_rdata = query_word[GLB_RD_LAT-1];
      vif.glb_path_rvalid = path_valid[GLB_RD_LAT-1];
      vif.glb_path_rdata = path_word[GLB_RD_LAT-1];
      vif.glb_query_gnt = vif.glb_query_req && ($urandom_range(99) < 60);
      vif.glb_path_gnt = vif.glb_path_req && ($urandom_range(99) < 60);
    endfunction
  endclass

  // Expected bases of one item, taken from host memory.
  class item_expect;
    int id;
    int q_bases[$];
    int p_bases[$];
    bit edit;
    int first_row;
    int rows;
    int rank;
    bit align;
  endclass

  // ---------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------
  memory_model mem;
  dma_model dma;
  glb_model glb;
  job_spec jobs[$];
  job_spec slot_job[3];
  job_spec issue_q[$];  // jobs waiting to be handed over
  item_expect expects[int];
  int cycle = 0;
  int errors = 0;
  int next_item_id = 1;

  // execute models
  int pea_due = -1;
  int pea_op;
  int gpf_due = -1;
  bit gpf_wait_pea;
  int flt_due = -1;
  int flt_op;
  int tbk_due = -1;
  bit tbk_wait_items;
  bit align_items_made;
  int phase_hold = 0;  // extra cycles before the EDIT and ALIGN answers
  logic [251:0] cur_xcmd;
  int wb_due_q[$];
  logic [69:0] wb_tres_q[$];
  logic [159:0] item_out_q[$];
  int items_open;  // handed to flt stream and not yet finished by a row
  bit flt_wait_items;
  // rows
  int row_busy_left[ROWS];
  int row_read_slot[ROWS];
  logic [255:0] sbuf[ROWS][2][2][16];
  // mode measurement
  int last_issue_cycle = -1;
  int last_issue_mode = -1;
  int stall_count = 0;
  int switch_exact = 0;
  int switch_other = 0;
  // half ownership per parity
  // These flags stay beside the owner tables below because they also fail a
  // second load of one tile to the base of a half it already holds, which the
  // tables accept.
  bit anchor_owned[2];
  bit seq_owned[2];
  bit ir_owned[2];
  job_spec anchor_owner[2];
  job_spec seq_owner[2];
  job_spec ir_owner[2];
  int wb_parity_q[$];
  // half owners as the ports show them
  tile_spec load_tile_q[$];  // loads taken, in done order
  job_spec pf_job_q[$];
  int pf_addr_q[$];
  tile_spec pea_tile;
  tile_spec gpf_tile;
  tile_spec flt_tile;  // last command other than WRITEBACK
  tile_spec tbk_tile;
  int hazard_waits = 0;  // tiles behind a refused one that waited for a running tile's halves
  int cur_parity;
  int swaps = 0;
  int overlap_seen = 0;
  bit executing;
  int items_checked = 0;
  int multicast_seen = 0;
  int overtakes = 0;  // sequential items handed over while an older bubble path waited
  int placed_past_bubble = 0;  // placements made while a bubble path waited for its row
  int off_block = 0;  // bubble paths taken by a row outside their block row
  int query_back_to_back = 0;  // query reads granted in two cycles in a row
  int path_back_to_back = 0;
  int lane_overlap = 0;  // cycles a lane works on an item while an earlier one's words wait
  bit query_granted_last = 0;
  bit path_granted_last = 0;

  int last_load_parity = 0;
  bit debug = $test$plusargs("debug");
  // requests after an abort
  int abort_age[3];
  bit req_prev_valid[3];
  bit req_prev_fire[3];
  int anchor_aborts_seen = 0;

  function automatic bit abort_live();
    for (int s = 0; s < 3; s++) if (slot_job[s] != null && slot_job[s].abort) return 1'b1;
    return 1'b0;
  endfunction

  function automatic job_spec job_of_slot(int slot);
    return slot_job[slot];
  endfunction

  // A request or result must name a live job.
  function automatic job_spec live_job(int slot, string what);
    if (slot_job[slot] == null) begin
      $display("FAIL: %s for empty slot %0d at cycle %0d", what, slot, cycle);
      errors++;
    end
    return slot_job[slot];
  endfunction

  function automatic tile_spec tile_of(job_spec job, int index);
    if (job == null) return null;
    foreach (job.tiles[i]) if (job.tiles[i].index == index) return job.tiles[i];
    return null;
  endfunction

  // ---------------------------------------------------------------------
  // Generators
  // ---------------------------------------------------------------------
  longint host_next = 64'h10_0000;

  function automatic longint alloc(int bytes);
    longint a = host_next;
    host_next += ((bytes + 4095) / 4096 + 1) * 4096;
    return a;
  endfunction

  function automatic longint make_bin(int seq_words);
    longint addr = alloc(64 + seq_words * 32);
    logic [255:0] header = '0;
    header[31:0] = 32'h424C_5348;
    header[255:224] = 32'd64;
    mem.host[addr>>5] = header;
    mem.host[(addr>>5)+1] = '0;
    mem.fill_random(addr + 64, seq_words);
    return addr;
  endfunction

  function automatic job_spec make_job(int id, longint bin_addr, longint bin_gen, int tiles, int a,
                                       int i, int s, int t);
    job_spec job = new();
    job.id = id;
    job.tag = 32'h1000 + id;
    job.bin_addr = bin_addr;
    job.bin_size = 64 + 64 * 32;
    job.bin_gen = bin_gen;
    job.banks[0] = a;
    job.banks[1] = i;
    job.banks[2] = s;
    job.banks[3] = t;
    job.expect_status = JOB_OK;
    job.expect_code = -1;
    job.expect_class = -1;
    job.table_addr = alloc(32 * tiles);
    job.first_request_cycle = -1;
    for (int k = 0; k < tiles; k++) begin
      tile_spec tile;
      tile = new();
      tile.index = k;
      tile.anchors = $urandom_range(60, 2);
      tile.query_len = $urandom_range(3000, 200);
      tile.anchor_addr = alloc(16 * tile.anchors + 32);
      tile.query_addr = alloc(int'(tile.query_len / 4) + 64);
      mem.fill_random(tile.anchor_addr, (tile.anchors + 1) / 2);
      mem.fill_random(tile.query_addr, int'((tile.query_len + 127) / 128));
      tile.load_error_class = CLASS_QUERY;
      tile.expect_status = REC_OK;
      tile.record_status = -1;
      tile.capacity = 64;
      job.tiles.push_back(tile);
    end
    return job;
  endfunction

  // Writes the tile table after the test has edited the tiles.
  function automatic void write_table(job_spec job);
    foreach (job.tiles[k]) begin
      tile_spec tile = job.tiles[k];
      logic [255:0] td = '0;
      td[31:0] = 32'h5000 + job.id * 64 + k;
      td[63:32] = tile.query_len[31:0];
      td[103:64] = tile.anchor_addr[39:0];
      td[116:104] = tile.anchors[12:0];
      td[167:128] = tile.query_addr[39:0];
      td[231:192] = 40'h80_0000 + 40'(job.id * 4096 + k * 256);
      td[255:232] = 24'(tile.capacity);
      mem.host[(job.table_addr>>5)+k] = td;
      if (tile.desc_error) mem.error_word[(job.table_addr>>5)+k] = 1'b1;
      if (tile.load_error) begin
        longint bad = (tile.load_error_class == CLASS_ANCHOR) ? tile.anchor_addr : tile.query_addr;
        mem.error_word[bad>>5] = 1'b1;
        if (tile.load_decerr) mem.decerr_word[bad>>5] = 1'b1;
      end
    end
    if (job.pf_error) mem.error_word[(job.bin_addr>>5)+5] = 1'b1;
  endfunction

  // Independent capacity bound of the algorithm specification.
  function automatic bit fits(job_spec job, tile_spec tile);
    longint a_room = job.banks[0] * BANK_BYTES;
    longint i_room = job.banks[1] * BANK_BYTES;
    longint s_room = job.banks[2] * BANK_BYTES;
    longint t_room = job.banks[3] * BANK_BYTES;
    longint rc = 64, rp = 64;
    longint ir_need = 8 * tile.anchors + (((32 * rc + 64 * rp) * tile.anchors + 255) >> 8);
    return (16 * tile.anchors <= a_room) && (32 * ((tile.query_len + 127) / 128) <= s_room) &&
        (ir_need <= i_room) && (job.bin_size <= t_room);
  endfunction

  function automatic logic [527:0] job_ctx(job_spec job);
    logic [527:0] ctx = '0;
    ctx[31:0] = job.tag[31:0];
    ctx[47:32] = 16'(job.tiles.size());
    ctx[55:48] = 8'd2;
    ctx[63:56] = 8'd4;
    ctx[103:64] = job.bin_addr[39:0];
    ctx[159:128] = job.bin_size[31:0];
    ctx[191:160] = job.bin_gen[31:0];
    ctx[231:192] = job.table_addr[39:0];
    ctx[263:256] = 8'(job.banks[0]);
    ctx[271:264] = 8'(job.banks[1]);
    ctx[279:272] = 8'(job.banks[2]);
    ctx[287:280] = 8'(job.banks[3]);
    ctx[375:368] = 8'd64;
    ctx[383:376] = 8'd64;
    ctx[527:512] = 16'(job.id);
    return ctx;
  endfunction

  // Items of the executing tile: a bubble with more paths than its block,
  // path-record items and plain stretches.
  function automatic void make_items(bit edit);
    job_spec job = job_of_slot(int'(cur_xcmd[4:3]));
    tile_spec tile = tile_of(job, int'(cur_xcmd[20:5]));
    int parity = int'(cur_xcmd[3+239]);
    int count = edit ? 11 : $urandom_range(6, 2);
    int ir_base = half_base(job.banks, BANK_IR, parity, GLB_ROW_W);
    longint seq_area = job.bin_addr + 64;
    int bubble_q_start = $urandom_range(int'(tile.query_len) - 1, 0);
    int bubble_q_len = $urandom_range(300, 0);
    for (int k = 0; k < count; k++) begin
      logic [159:0] item = '0;
      item_expect e = new();
      int q_start, q_len, p_len;
      bit use_path;
      e.id   = next_item_id++;
      e.edit = edit;
      if (edit && k < 8) begin
        // Any value of the field names a row, taken modulo R.
        e.first_row = $urandom_range(15, 0);
        e.rows = (ROWS > 2) ? 3 : 1;
        e.rank = k;
        q_start = bubble_q_start;
        q_len = bubble_q_len;
      end else begin
        e.first_row = 0;
        e.rows = 0;
        e.rank = 0;
        q_start = $urandom_range(int'(tile.query_len) - 1, 0);
        q_len = $urandom_range(400, 0);
        if ($urandom_range(9) == 0) q_len = $urandom_range(2600, 2000);
      end
      if (q_start + q_len > tile.query_len) q_len = int'(tile.query_len) - q_start;
      use_path = edit || ($urandom_range(1) == 1);
      item[15:0] = 16'(e.id);
      item[16] = edit;
      item[48:17] = 32'(q_start);
      item[68:49] = 20'(q_len);
      item[133:130] = 4'(e.first_row);
      item[138:134] = 5'(e.rows);
      item[143:139] = 5'(e.rank);
      item[157:156] = cur_xcmd[4:3];
      item[158] = 1'(parity);
      for (int b = 0; b < q_len && b < MAX_BASES; b++)
      e.q_bases.push_back(mem.host_base(tile.query_addr, q_start + b));
      if (use_path) begin
        // a path record in the IR half with up to six stretches
        int rec = ir_base + 16 + 8 * (e.id % 16);
        int stretches = $urandom_range(6, 0);
        logic [255:0] header = '0;
        p_len = 0;
        header[35:20] = 16'(stretches);
        mem.glb[rec] = header;
        for (int v = 0; v < stretches; v++) begin
          int base = $urandom_range(64 * 128 - 200, 0);
          int len = $urandom_range(150, 0);
          logic [255:0] w = mem.glb_word(rec + 1 + v / 4);
          w[(v%4)*64+16+:24] = 24'(base);
          w[(v%4)*64+40+:16] = 16'(len);
          mem.glb[rec+1+v/4] = w;
          for (int b = 0; b < len; b++) begin
            if (e.p_bases.size() < MAX_BASES)
              e.p_bases.push_back(mem.host_base(seq_area, base + b));
          end
          p_len += len;
        end
        item[88:69] = 20'(p_len);
        item[104:89] = 16'(rec);
        item[105] = 1'b1;
      end else begin
        int base = $urandom_range(64 * 128 - 400, 0);
        p_len = $urandom_range(300, 0);
        item[88:69] = 20'(p_len);
        item[129:106] = 24'(base);
        for (int b = 0; b < p_len; b++) e.p_bases.push_back(mem.host_base(seq_area, base + b));
      end
      item[159] = (k == count - 1);
      expects[e.id] = e;
      item_out_q.push_back(item);
      items_open++;
    end
  endfunction

  // ---------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------

  // A request that is new after the abort had two edges to reach the design
  // belongs to an aborted job, which must issue none.
  function automatic void check_request(int port, bit valid, bit ready, int slot, string what);
    if (valid && (!req_prev_valid[port] || req_prev_fire[port]) && abort_age[slot] >= 2) begin
      $display("FAIL: new %s request of aborted slot %0d at cycle %0d", what, slot, cycle);
      errors++;
    end
    req_prev_valid[port] = valid;
    req_prev_fire[port]  = valid && ready;
  endfunction
  bit pea_cmd_fire, gpf_cmd_fire, flt_cmd_fire, tbk_cmd_fire;

  task automatic note_op(int op);
    job_spec  job = job_of_slot(int'(vif.seq_xcmd[4:3]));
    tile_spec tile;
    if (job == null) begin
      $display("FAIL: operation %0d for an empty slot %0d", op, vif.seq_xcmd[4:3]);
      errors++;
      return;
    end
    tile = tile_of(job, int'(vif.seq_xcmd[20:5]));
    if (tile == null) begin
      $display("FAIL: operation %0d for unknown tile %0d of job %0d", op, vif.seq_xcmd[20:5],
               job.id);
      errors++;
      return;
    end
    tile.ops.push_back(op);
    if (debug) $display("%0d: job %0d tile %0d op %0d", cycle, job.id, tile.index, op);
    if (op == OP_WB) begin
      tile.record_status = int'(vif.seq_xcmd[251:244]);
      tile.record_code = int'(vif.seq_xcmd[XCMD_LOAD_CODE_LSB+:8]);
      tile.record_class = int'(vif.seq_xcmd[XCMD_LOAD_CLASS_LSB+:4]);
    end
    if (job.abort && job.abort_after_ops > 0) begin
      job.abort_after_ops--;
    end
  endtask

  // HALF OWNERSHIP
  function automatic tile_spec xcmd_tile();
    return tile_of(job_of_slot(int'(vif.seq_xcmd[4:3])), int'(vif.seq_xcmd[20:5]));
  endfunction

  // The tile whose anchors or query a load reads, found by its host address.
  function automatic tile_spec tile_of_load(job_spec job, int kind, longint addr);
    foreach (job.tiles[i]) begin
      tile_spec tile = job.tiles[i];
      longint base = (kind == KIND_ANCHOR) ? tile.anchor_addr : tile.query_addr;
      longint bytes = (kind == KIND_ANCHOR) ? 16 * tile.anchors : (tile.query_len + 3) / 4;
      if (addr >= base && addr < base + bytes) return tile;
    end
    return null;
  endfunction

  function automatic int half_of(job_spec job, int kind, int addr);
    int bank = bank_of_kind(kind);
    for (int h = 0; h < 2; h++) begin
      int base = half_base(job.banks, bank, h, GLB_ROW_W);
      if (addr >= base && addr < base + (job.banks[bank] << GLB_ROW_W)) return h;
    end
    return -1;
  endfunction

  // The tile before this one in submission order, across jobs.
  function automatic tile_spec tile_before(job_spec job, tile_spec tile);
    if (tile.index > 0) return job.tiles[tile.index-1];
    foreach (jobs[j]) begin
      if (jobs[j] == job) return (j > 0 && jobs[j-1].tiles.size() > 0) ?
          jobs[j-1].tiles[jobs[j-1].tiles.size()-1] : null;
    end
    return null;
  endfunction

  // Give-back rule of Microarchitecture, Job and tile flow.
  // An aborted or failed-image tile that Execute has not taken is let go when
  // the abort or failure is seen, because the ports do not show when Execute
  // drops it.
  function automatic bit holds(job_spec job, tile_spec tile, int kind);
    if (tile.loads_out > 0) return 1'b1;
    if (tile.load_failed || tile.ended) return 1'b0;
    if (!tile.taken) return !(job.abort_seen || job.image_failed);
    if (kind == KIND_ANCHOR) return !tile.lc_done;
    if (job.abort_seen) return tile.align_issued ? !tile.tbk_answered : (tile.ops_open > 0);
    return !(tile.flt_aligned && tile.tbk_answered);
  endfunction

  function automatic void note_command(tile_spec tile, bit counted);
    if (tile == null) return;
    tile.taken = 1'b1;
    if (counted) tile.ops_open++;
  endfunction

  function automatic void note_answer(tile_spec tile);
    if (tile != null && tile.ops_open > 0) tile.ops_open--;
  endfunction

  function automatic void track_halves();
    job_spec  job;
    tile_spec tile;
    int op = int'(vif.seq_xcmd[2:0]);

    // loads taken, checked against the owners before this cycle's answers
    if (vif.seq_dma_load_req_valid && vif.dma_seq_load_req_ready) begin
      int kind = (vif.seq_dma_load_req[67:64] == CLASS_ANCHOR) ? KIND_ANCHOR : KIND_QUERY;
      int addr = int'(vif.seq_dma_load_req[89:74]);
      int words = (int'(vif.seq_dma_load_req[63:40]) + 31) / 32;
      int half = -1;
      job  = job_of_slot(int'(vif.seq_dma_load_req[69:68]));
      tile = (job != null) ? tile_of_load(job, kind, longint'(vif.seq_dma_load_req[39:0])) : null;
      if (tile != null) half = half_of(job, kind, addr);
      if (tile == null || half < 0) begin
        $display("FAIL: cycle %0d: load request %h names no tile or no half", cycle,
                 vif.seq_dma_load_req);
        errors++;
      end else begin
        int bank = bank_of_kind(kind);
        if (addr + words > half_base(job.banks, bank, half, GLB_ROW_W) +
            (job.banks[bank] << GLB_ROW_W)) begin
          $display("FAIL: cycle %0d: load of job %0d tile %0d runs past the end of its half",
                   cycle, job.id, tile.index);
          errors++;
        end
        errors += glb.check_write(addr, words, job, tile, cycle);

        // first load of a tile behind a refused one that waited for the halves
        if (tile.loads_taken == 0) begin
          tile_spec previous = tile_before(job, tile);
          int given = glb.given_back[KIND_ANCHOR][half];
          if (glb.given_back[KIND_QUERY][half] > given) given = glb.given_back[KIND_QUERY][half];
          if (previous != null && previous.capacity < 2 && previous.result_seen && given >= 0 &&
              previous.result_cycle < given && cycle - given <= WAIT_WINDOW)
            hazard_waits++;
        end

        glb.claim(kind, half, job, tile, cycle);
        tile.loads_out++;
        tile.loads_taken++;
        load_tile_q.push_back(tile);
      end
    end
    if (vif.seq_dma_pf_req_valid && vif.dma_seq_pf_req_ready &&
        job_of_slot(int'(vif.seq_dma_pf_req[69:68])) != null) begin
      pf_job_q.push_back(job_of_slot(int'(vif.seq_dma_pf_req[69:68])));
      pf_addr_q.push_back(int'(vif.seq_dma_pf_req[89:74]));
    end

    // answers
    if (vif.pea_seq_done_valid && vif.seq_pea_done_ready) begin
      if (vif.pea_seq_done_op == OP_LC && pea_tile != null) pea_tile.lc_done = 1'b1;
      note_answer(pea_tile);
    end
    if (vif.gpf_seq_done_valid && vif.seq_gpf_done_ready) note_answer(gpf_tile);
    if (vif.flt_seq_done_valid && vif.seq_flt_done_ready && vif.flt_seq_done_op != OP_WB) begin
      if (vif.flt_seq_done_op == OP_ALIGN && flt_tile != null) flt_tile.flt_aligned = 1'b1;
      note_answer(flt_tile);
    end
    if (vif.tbk_seq_done_valid && vif.seq_tbk_done_ready && tbk_tile != null)
      tbk_tile.tbk_answered = 1'b1;

    // load and image dones
    if (vif.dma_seq_done_valid[0] && load_tile_q.size() > 0) begin
      tile = load_tile_q.pop_front();
      tile.loads_out--;
      if (vif.dma_rd_done[5]) tile.load_failed = 1'b1;
    end
    if (vif.glb_fill_valid) begin
      foreach (pf_addr_q[i])
      if (pf_addr_q[i] == int'(vif.glb_fill_addr) && vif.glb_fill_magic != BIN_MAGIC)
        pf_job_q[i].image_failed = 1'b1;
    end
    if (vif.dma_seq_done_valid[1] && pf_job_q.size() > 0) begin
      job = pf_job_q.pop_front();
      void'(pf_addr_q.pop_front());
      if (vif.dma_rd_done[5]) job.image_failed = 1'b1;
    end

    // commands
    if (vif.seq_pea_cmd_valid && vif.pea_seq_cmd_ready) begin
      pea_tile = xcmd_tile();
      note_command(pea_tile, 1'b1);
    end
    if (vif.seq_gpf_cmd_valid && vif.gpf_seq_cmd_ready) begin
      gpf_tile = xcmd_tile();
      note_command(gpf_tile, 1'b1);
    end
    if (vif.seq_flt_cmd_valid && vif.flt_seq_cmd_ready) begin
      tile = xcmd_tile();
      note_command(tile, op == OP_LC || op == OP_EDIT || op == OP_GC || op == OP_ALIGN);
      if (op == OP_WB && tile != null) tile.ended = 1'b1;
      if (op != OP_WB) flt_tile = tile;
    end
    if (vif.seq_tbk_cmd_valid && vif.tbk_seq_cmd_ready) begin
      tbk_tile = xcmd_tile();
      note_command(tbk_tile, 1'b0);
      if (op == OP_ALIGN && tbk_tile != null) tbk_tile.align_issued = 1'b1;
    end
    for (int s = 0; s < 3; s++) begin
      if (vif.cmd_seq_abort[s] && slot_job[s] != null) slot_job[s].abort_seen = 1'b1;
    end

    // halves given back
    for (int kind = 0; kind < 2; kind++) begin
      for (int h = 0; h < 2; h++) begin
        if (glb.owner_tile[kind][h] != null &&
            !holds(glb.owner_job[kind][h], glb.owner_tile[kind][h], kind))
          glb.give_back(kind, h, cycle);
      end
    end

    // job results: every half of the job must be back
    if (vif.seq_cmd_job_valid && vif.cmd_seq_job_done_ready) begin
      job = job_of_slot(int'(vif.seq_cmd_job[1:0]));
      for (int kind = 0; kind < 2; kind++) begin
        for (int h = 0; h < 2; h++) begin
          if (job != null && glb.owner_job[kind][h] == job) begin
            $display("FAIL: cycle %0d: job %0d ended while its tile %0d holds %s half %0d", cycle,
                     job.id, glb.owner_tile[kind][h].index,
                     (kind == KIND_ANCHOR) ? "anchor" : "query", h);
            errors++;
            glb.give_back(kind, h, cycle);
          end
        end
      end
    end
  endfunction

  task automatic sample ();
    int parity;
    job_spec job;
    track_halves();
    pea_cmd_fire = vif.seq_pea_cmd_valid && vif.pea_seq_cmd_ready;
    gpf_cmd_fire = vif.seq_gpf_cmd_valid && vif.gpf_seq_cmd_ready;
    flt_cmd_fire = vif.seq_flt_cmd_valid && vif.flt_seq_cmd_ready;
    tbk_cmd_fire = vif.seq_tbk_cmd_valid && vif.tbk_seq_cmd_ready;
    parity = int'(vif.seq_xcmd[3+239]);

    // operation log, one entry per operation taken by its first unit
    if (flt_cmd_fire) begin
      note_op(int'(vif.seq_xcmd[2:0]));
      cur_xcmd = vif.seq_xcmd;
    end else if (tbk_cmd_fire && vif.seq_xcmd[2:0] == OP_RELEASE) begin
      note_op(OP_RELEASE);
      cur_xcmd = vif.seq_xcmd;
    end

    // IR half use: LC needs its parity free, writeback frees it
    if (flt_cmd_fire && vif.seq_xcmd[2:0] == OP_LC) begin
      if (ir_owned[parity] && !(ir_owner[parity] != null && ir_owner[parity].abort)) begin
        $display("FAIL: LC on IR half %0d before its writeback finished", parity);
        errors++;
      end
      ir_owned[parity] = 1'b1;
      ir_owner[parity] = job_of_slot(int'(vif.seq_xcmd[4:3]));
      cur_parity = parity;
      executing = 1'b1;
    end
    if (flt_cmd_fire && vif.seq_xcmd[2:0] == OP_WB) begin
      ir_owned[parity] = 1'b1;
      wb_parity_q.push_back(parity);
      executing = 1'b0;
    end

    // unit models take commands
    if (pea_cmd_fire) begin
      pea_op  = int'(vif.seq_xcmd[2:0]);
      pea_due = cycle + ((pea_op == OP_LC) ? $urandom_range(120, 20) : $urandom_range(40, 5));
      if (vif.seq_pea_mode != 2'd0) begin
        $display("FAIL: chain operation issued in mode %0d", vif.seq_pea_mode);
        errors++;
      end
    end
    if (gpf_cmd_fire) begin
      gpf_wait_pea = (pea_due >= 0);
      gpf_due = gpf_wait_pea ? -1 : cycle + $urandom_range(60, 0);
    end
    if (flt_cmd_fire) begin
      flt_op = int'(vif.seq_xcmd[2:0]);
      cur_xcmd = vif.seq_xcmd;
      flt_wait_items = 1'b0;
      case (flt_op)
        OP_LC:   flt_due = cycle + $urandom_range(30, 3);
        OP_GC:   flt_due = cycle + $urandom_range(30, 3);
        OP_EDIT: begin
          make_items(1'b1);
          flt_wait_items = 1'b1;
          flt_due = -1;
        end
        OP_ALIGN: begin
          make_items(1'b0);
          align_items_made = 1'b1;
          flt_due = cycle + $urandom_range(20, 1);
        end
        OP_WB: begin
          logic [69:0] tres = '0;
          tres[1:0]   = vif.seq_xcmd[4:3];
          tres[17:2]  = vif.seq_xcmd[20:5];
          tres[25:18] = vif.seq_xcmd[251:244];
          wb_due_q.push_back(cycle + $urandom_range(60, 5));
          wb_tres_q.push_back(tres);
          flt_due = -1;
        end
        default: flt_due = -1;
      endcase
    end
    if (tbk_cmd_fire) begin
      if (vif.seq_xcmd[2:0] == OP_ALIGN) begin
        tbk_wait_items = 1'b1;
        tbk_due = -1;
      end else begin
        tbk_wait_items = 1'b0;
        tbk_due = cycle + $urandom_range(10, 1);
      end
    end

    // half releases seen by the model
    if (vif.pea_seq_done_valid && vif.pea_seq_done_op == OP_LC) anchor_owned[cur_parity] = 1'b0;
    if (vif.flt_seq_done_valid && vif.flt_seq_done_op == OP_WB) begin
      ir_owned[wb_parity_q.pop_front()] = 1'b0;
    end

    // no new request of an aborted job
    for (int s = 0; s < 3; s++) abort_age[s] = vif.cmd_seq_abort[s] ? abort_age[s] + 1 : 0;
    check_request(0, vif.seq_dma_td_req_valid, vif.dma_seq_td_req_ready,
                  int'(vif.seq_dma_td_req[69:68]), "descriptor");
    check_request(1, vif.seq_dma_load_req_valid, vif.dma_seq_load_req_ready,
                  int'(vif.seq_dma_load_req[69:68]), "load");
    check_request(2, vif.seq_dma_pf_req_valid, vif.dma_seq_pf_req_ready,
                  int'(vif.seq_dma_pf_req[69:68]), "prefetch");

    // abort while an anchor request waits for the memory port
    if (vif.seq_dma_load_req_valid && vif.seq_dma_load_req[67:64] == CLASS_ANCHOR) begin
      job = slot_job[int'(vif.seq_dma_load_req[69:68])];
      if (job != null && job.abort_on_load) begin
        if (!job.abort) begin
          job.abort = 1'b1;
          job.abort_after_ops = 0;
        end
        if (vif.dma_seq_load_req_ready && abort_age[job.slot] >= 2) anchor_aborts_seen++;
      end
    end

    // loads: a half is written only after its owner released it
    job = null;
    if (vif.seq_dma_load_req_valid && vif.dma_seq_load_req_ready)
      job = live_job(int'(vif.seq_dma_load_req[69:68]), "load request");
    if (job != null) begin
      for (int h = 0; h < 2; h++) begin
        int glb_addr = int'(vif.seq_dma_load_req[89:74]);
        if (vif.seq_dma_load_req[67:64] == CLASS_ANCHOR && glb_addr == half_base(
                job.banks, BANK_ANCHOR, h, GLB_ROW_W
            )) begin
          if (anchor_owned[h] && !abort_live() && !anchor_owner[h].abort) begin
            $display("FAIL: anchors loaded into half %0d before its LC finished", h);
            errors++;
          end
          anchor_owned[h] = 1'b1;
          anchor_owner[h] = job;
        end
        if (vif.seq_dma_load_req[67:64] == CLASS_QUERY && glb_addr == half_base(
                job.banks, BANK_SEQ, h, GLB_ROW_W
            )) begin
          if (seq_owned[h] && !abort_live() && !seq_owner[h].abort) begin
            $display("FAIL: query loaded into half %0d before its alignment finished", h);
            errors++;
          end
          seq_owned[h] = 1'b1;
          seq_owner[h] = job;
        end
      end
      if (executing) overlap_seen++;
      last_load_parity = (int'(vif.seq_dma_load_req[89:74]) ==
                          half_base(job.banks, BANK_ANCHOR, 1, GLB_ROW_W)) ? 1 : last_load_parity;
      if (int'(vif.seq_dma_load_req[89:74]) == half_base(job.banks, BANK_ANCHOR, 0, GLB_ROW_W))
        last_load_parity = 0;
      job.loads_seen++;
      if (job.first_request_cycle < 0) job.first_request_cycle = cycle;
    end
    job = null;
    if (vif.seq_dma_pf_req_valid && vif.dma_seq_pf_req_ready)
      job = live_job(int'(vif.seq_dma_pf_req[69:68]), "prefetch request");
    if (job != null) begin
      job.prefetches++;
      if (job.abort_on_prefetch) begin
        job.abort = 1'b1;
        job.abort_after_ops = 0;
      end
      if (job.first_request_cycle < 0) job.first_request_cycle = cycle;
      if (int'(vif.seq_dma_pf_req[89:74]) != half_base(
              job.banks, BANK_TOPOLOGY, int'(vif.seq_dma_pf_req[70]), GLB_ROW_W
          )) begin
        $display("FAIL: prefetch of job %0d to buffer address %0h", job.id,
                 vif.seq_dma_pf_req[89:74]);
        errors++;
      end
    end
    if (vif.seq_gpf_swap) swaps++;
    // a failed load gives both halves back
    if (vif.dma_seq_done_valid[0] && vif.dma_rd_done[5]) begin
      anchor_owned[last_load_parity] = 1'b0;
      seq_owned[last_load_parity] = 1'b0;
    end

    // tile and job results
    if (vif.seq_cmd_tile_valid && vif.cmd_seq_tile_ready) begin
      tile_spec tile;
      job  = job_of_slot(int'(vif.seq_cmd_tile[1:0]));
      tile = tile_of(job, int'(vif.seq_cmd_tile[17:2]));
      if (tile == null || tile.result_seen) begin
        $display("FAIL: unexpected tile result %h", vif.seq_cmd_tile);
        errors++;
      end else begin
        tile.result_seen = 1'b1;
        tile.result_cycle = cycle;
        tile.result_status = int'(vif.seq_cmd_tile[25:18]);
        tile.result_code = int'(vif.seq_cmd_tile[33:26]);
        tile.result_class = int'(vif.seq_cmd_tile[37:34]);
        tile.result_bytes = longint'(vif.seq_cmd_tile[69:38]);
        if (tile.desc_error && (vif.seq_cmd_tile[25:18] != REC_BUS_ERROR ||
                                vif.seq_cmd_tile[37:34] != CLASS_TILE_DESC)) begin
          $display("FAIL: descriptor error of job %0d tile %0d reported as %h", job.id, tile.index,
                   vif.seq_cmd_tile);
          errors++;
        end
      end
    end
    job = null;
    if (vif.seq_cmd_job_valid && vif.cmd_seq_job_done_ready)
      job = live_job(int'(vif.seq_cmd_job[1:0]), "job result");
    if (job != null) begin
      job.done = 1'b1;
      job.done_cycle = cycle;
      if (debug) $display("%0d: job %0d done status %0d", cycle, job.id, vif.seq_cmd_job[9:2]);
      if (int'(vif.seq_cmd_job[9:2]) != job.expect_status) begin
        $display("FAIL: job %0d status %0d, expected %0d", job.id, vif.seq_cmd_job[9:2],
                 job.expect_status);
        errors++;
      end
      if (job.expect_code >= 0 && (int'(vif.seq_cmd_job[17:10]) != job.expect_code ||
                                   int'(vif.seq_cmd_job[21:18]) != job.expect_class)) begin
        $display("FAIL: job %0d code %0h class %0d, expected %0h class %0d", job.id,
                 vif.seq_cmd_job[17:10], vif.seq_cmd_job[21:18], job.expect_code,
                 job.expect_class);
        errors++;
      end
      slot_job[job.slot] = null;
    end

    // rows: sequence buffer writes and item hand-over
    for (int r = 0; r < ROWS; r++) begin
      if (vif.seq_pea_sbuf_we[r]) begin
        sbuf[r][vif.seq_pea_sbuf_slot][vif.seq_pea_sbuf_path][vif.seq_pea_sbuf_addr] =
            vif.seq_pea_sbuf_data;
      end
      if (vif.seq_pea_item_valid[r] && vif.pea_seq_item_ready[r]) take_item(r);
    end
    if ($countones(vif.seq_pea_sbuf_we) > 1) multicast_seen++;
    if (dut.u_sched.open_place && (dut.u_sched.fixed_valid & ~dut.u_sched.fixed_place) != '0)
      placed_past_bubble++;
    if (vif.glb_query_req && vif.glb_query_gnt && query_granted_last) query_back_to_back++;
    if (vif.glb_path_req && vif.glb_path_gnt && path_granted_last) path_back_to_back++;
    query_granted_last = vif.glb_query_req && vif.glb_query_gnt;
    path_granted_last = vif.glb_path_req && vif.glb_path_gnt;
    if ((dut.u_feed.u_query_lane.out_valid && dut.u_feed.u_query_lane.walk_busy_q &&
         dut.u_feed.u_query_lane.out_tag != dut.u_feed.u_query_lane.walk_tag_q) ||
        (dut.u_feed.g_path_lane[0].u_path_lane.out_valid &&
         dut.u_feed.g_path_lane[0].u_path_lane.walk_busy_q &&
         dut.u_feed.g_path_lane[0].u_path_lane.out_tag !=
         dut.u_feed.g_path_lane[0].u_path_lane.walk_tag_q) ||
        (dut.u_feed.g_path_lane[1].u_path_lane.out_valid &&
         dut.u_feed.g_path_lane[1].u_path_lane.walk_busy_q &&
         dut.u_feed.g_path_lane[1].u_path_lane.out_tag !=
         dut.u_feed.g_path_lane[1].u_path_lane.walk_tag_q))
      lane_overlap++;

    // mode switch figure
    if ((pea_cmd_fire || (vif.seq_pea_item_valid & vif.pea_seq_item_ready) != 0)) begin
      int mode = pea_cmd_fire ? 0 : (vif.seq_pea_item[16] ? 2 : 1);
      if (last_issue_mode >= 0 && mode != last_issue_mode) begin
        if (cycle - last_issue_cycle - stall_count == 3) switch_exact++;
        else switch_other++;
      end
      last_issue_mode = mode;
      last_issue_cycle = cycle;
      stall_count = 0;
    end else begin
      stall_count += int'(vif.seq_prf_stall[4]) + int'(vif.seq_prf_stall[0]);
    end
  endtask

  // A row checks its slot against host memory when it takes the item.
  task automatic take_item(int r);
    logic [159:0] item = vif.seq_pea_item;
    int id = int'(item[15:0]);
    int slot = row_read_slot[r];
    item_expect e;
    row_read_slot[r] = 1 - slot;
    if (!expects.exists(id)) begin
      $display("FAIL: row %0d got unknown item %0d", r, id);
      errors++;
      return;
    end
    e = expects[id];
    if (e.edit && e.rows == 0) begin
      foreach (expects[older]) begin
        if (older < id && expects[older].edit && expects[older].rows != 0) begin
          overtakes++;
          break;
        end
      end
    end
    // A path may run off its block row once that row's second slot is taken.
    if (e.edit && e.rows != 0 && r != (e.first_row + (e.rank % e.rows)) % ROWS) begin
      off_block++;
    end
    if (vif.seq_pea_mode != (e.edit ? 2'd2 : 2'd1)) begin
      $display("FAIL: item %0d handed over in mode %0d", id, vif.seq_pea_mode);
      errors++;
    end
    foreach (e.q_bases[b]) begin
      if (int'(sbuf[r][slot][0][b/128][2*(b%128)+:2]) != e.q_bases[b]) begin
        $display("FAIL: item %0d row %0d slot %0d query base %0d", id, r, slot, b);
        if (debug) begin
          $display("  q_start %0d q_len %0d word0 %h", item[48:17], item[68:49],
                   sbuf[r][slot][0][0][31:0]);
          for (int x = 0; x < 16; x++) $write("%0d", e.q_bases[x]);
          $display("");
        end
        errors++;
        break;
      end
    end
    foreach (e.p_bases[b]) begin
      if (int'(sbuf[r][slot][1][b/128][2*(b%128)+:2]) != e.p_bases[b]) begin
        $display("FAIL: item %0d row %0d slot %0d path base %0d", id, r, slot, b);
        errors++;
        break;
      end
    end
    items_checked++;
    row_busy_left[r] = $urandom_range(40, 4);
    expects.delete(id);
  endtask

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------
  bit job_valid;
  job_spec offered;
  bit tile_fire, item_fire;  // handshakes completed at this edge

  task automatic drive();
    if (tile_fire) vif.flt_seq_tile_valid = 1'b0;
    if (item_fire) vif.flt_seq_item_valid = 1'b0;
    tile_fire = 1'b0;
    item_fire = 1'b0;
    // command unit: jobs in order, aborts held until the result is taken
    if (vif.cmd_seq_job_valid && vif.seq_cmd_job_ready) begin
      offered = null;
    end
    if (offered == null && issue_q.size() > 0) begin
      int free_slot = -1;
      for (int s = 0; s < 3; s++) if (slot_job[s] == null && free_slot < 0) free_slot = s;
      if (free_slot >= 0) begin
        offered = issue_q.pop_front();
        offered.slot = free_slot;
        slot_job[free_slot] = offered;
        vif.cmd_job_ctx[free_slot*JCTX_W+:JCTX_W] = job_ctx(offered);
      end
    end
    vif.cmd_seq_job_valid = (offered != null);
    vif.cmd_seq_job_slot  = (offered != null) ? 2'(offered.slot) : 2'd0;
    for (int s = 0; s < 3; s++) begin
      vif.cmd_job_live[s] = (slot_job[s] != null);
      vif.cmd_seq_abort[s] = (slot_job[s] != null) && slot_job[s].abort &&
          (slot_job[s].abort_after_ops == 0) && (offered != slot_job[s]);
    end
    vif.cmd_seq_tile_ready = ($urandom_range(99) < 80);
    vif.cmd_seq_job_done_ready = ($urandom_range(99) < 80);

    dma.drive();
    glb.drive();

    // pea
    vif.pea_seq_cmd_ready = 1'b1;
    vif.pea_seq_done_valid = (pea_due >= 0 && cycle >= pea_due);
    vif.pea_seq_done_op = 3'(pea_op);
    if (vif.pea_seq_done_valid) begin
      pea_due = -1;
      if (pea_op == OP_LC && gpf_wait_pea) begin
        gpf_wait_pea = 1'b0;
        gpf_due = cycle + $urandom_range(60, 0);
      end
    end
    // gpf
    vif.gpf_seq_cmd_ready  = ($urandom_range(99) < 70);
    vif.gpf_seq_done_valid = (gpf_due >= 0 && cycle >= gpf_due);
    if (vif.gpf_seq_done_valid) gpf_due = -1;
    // flt: operation done, writeback done with the tile result
    vif.flt_seq_cmd_ready = ($urandom_range(99) < 70);
    if (flt_wait_items && items_open == 0 && item_out_q.size() == 0) begin
      flt_wait_items = 1'b0;
      flt_due = cycle + $urandom_range(10, 1) + phase_hold;
    end
    vif.flt_seq_done_valid = 1'b0;
    vif.flt_seq_done_op = 3'(flt_op);
    if (flt_due >= 0 && cycle >= flt_due && (flt_op != OP_ALIGN || item_out_q.size() == 0)) begin
      vif.flt_seq_done_valid = 1'b1;
      flt_due = -1;
    end else if (wb_due_q.size() > 0 && cycle >= wb_due_q[0] && !vif.flt_seq_tile_valid) begin
      vif.flt_seq_done_valid = 1'b1;
      vif.flt_seq_done_op = 3'(OP_WB);
      vif.flt_seq_tile_valid = 1'b1;
      vif.flt_seq_tile = wb_tres_q.pop_front();
      void'(wb_due_q.pop_front());
    end
    // flt items
    if (!vif.flt_seq_item_valid && item_out_q.size() > 0) begin
      vif.flt_seq_item_valid = 1'b1;
      vif.flt_seq_item = item_out_q.pop_front();
    end
    // tbk
    vif.tbk_seq_cmd_ready = ($urandom_range(99) < 70);
    if (tbk_wait_items && align_items_made && items_open == 0 && item_out_q.size() == 0 &&
        !vif.flt_seq_item_valid && flt_due < 0) begin
      tbk_wait_items = 1'b0;
      align_items_made = 1'b0;
      tbk_due = cycle + $urandom_range(10, 1) + phase_hold;
    end
    vif.tbk_seq_done_valid = (tbk_due >= 0 && cycle >= tbk_due);
    if (vif.tbk_seq_done_valid) begin
      if (!vif.seq_tbk_cmd_valid) seq_owned[cur_parity] = 1'b0;
      tbk_due = -1;
    end
    // rows
    for (int r = 0; r < ROWS; r++) begin
      if (row_busy_left[r] > 0) begin
        row_busy_left[r]--;
        if (row_busy_left[r] == 0) items_open--;
      end
      vif.pea_seq_row_busy[r]   = (row_busy_left[r] > 0);
      vif.pea_seq_item_ready[r] = (row_busy_left[r] == 0);
    end
  endtask

  task automatic retire();
    tile_fire = vif.flt_seq_tile_valid && vif.seq_flt_tile_ready;
    item_fire = vif.flt_seq_item_valid && vif.seq_flt_item_ready;
  endtask

  // ---------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------
  int quiet_failures = 0;

  // Neighbouring units are reset with the sequencer, so their outputs drop
  // at the same time.
  task automatic idle_inputs();
    vif.cmd_job_ctx = '0;
    vif.cmd_job_live = '0;
    vif.cmd_seq_job_valid = 1'b0;
    vif.cmd_seq_job_slot = '0;
    vif.cmd_seq_abort = '0;
    vif.cmd_seq_tile_ready = 1'b0;
    vif.cmd_seq_job_done_ready = 1'b0;
    vif.dma_seq_td_req_ready = 1'b0;
    vif.dma_seq_td_valid = 1'b0;
    vif.dma_rd_data = '0;
    vif.dma_rd_resp = '0;
    vif.dma_rd_last = 1'b0;
    vif.dma_rd_tag = '0;
    vif.dma_seq_load_req_ready = 1'b0;
    vif.dma_seq_pf_req_ready = 1'b0;
    vif.dma_seq_done_valid = '0;
    vif.dma_rd_done = '0;
    vif.glb_fill_valid = 1'b0;
    vif.glb_fill_addr = '0;
    vif.glb_fill_magic = '0;
    vif.glb_query_gnt = 1'b0;
    vif.glb_query_rvalid = 1'b0;
    vif.glb_query_rdata = '0;
    vif.glb_path_gnt = 1'b0;
    vif.glb_path_rvalid = 1'b0;
    vif.glb_path_rdata = '0;
    vif.pea_seq_cmd_ready = 1'b0;
    vif.pea_seq_done_valid = 1'b0;
    vif.pea_seq_done_op = '0;
    vif.gpf_seq_cmd_ready = 1'b0;
    vif.gpf_seq_done_valid = 1'b0;
    vif.flt_seq_cmd_ready = 1'b0;
    vif.flt_seq_done_valid = 1'b0;
    vif.flt_seq_done_op = '0;
    vif.tbk_seq_cmd_ready = 1'b0;
    vif.tbk_seq_done_valid = 1'b0;
    vif.flt_seq_item_valid = 1'b0;
    vif.flt_seq_item = '0;
    vif.pea_seq_item_ready = '0;
    vif.pea_seq_row_busy = '0;
    vif.flt_seq_tile_valid = 1'b0;
    vif.flt_seq_tile = '0;
  endtask

  // Valids, requests, writes and events must be low. Readies only need to be
  // known, because a ready alone starts no transfer.
  task automatic check_quiet(string when);
    logic [ROWS-1:0] item_valid = vif.seq_pea_item_valid;
    logic [ROWS-1:0] sbuf_we = vif.seq_pea_sbuf_we;
    logic [19:0] events = {
      vif.seq_cmd_tile_valid,
      vif.seq_cmd_job_valid,
      vif.seq_dma_td_req_valid,
      vif.seq_dma_load_req_valid,
      vif.seq_dma_pf_req_valid,
      vif.glb_query_req,
      vif.glb_path_req,
      vif.seq_pea_cmd_valid,
      vif.seq_gpf_cmd_valid,
      vif.seq_flt_cmd_valid,
      vif.seq_tbk_cmd_valid,
      vif.seq_gpf_swap,
      vif.seq_prf_stall,
      vif.seq_prf_issue,
      vif.seq_prf_tile_done
    };
    logic [8:0] readies = {
      vif.seq_cmd_job_ready,
      vif.seq_dma_td_ready,
      vif.seq_dma_done_ready,
      vif.seq_pea_done_ready,
      vif.seq_gpf_done_ready,
      vif.seq_flt_done_ready,
      vif.seq_tbk_done_ready,
      vif.seq_flt_item_ready,
      vif.seq_flt_tile_ready
    };
    if (events !== '0 || item_valid !== '0 || sbuf_we !== '0 || $isunknown(readies)) begin
      if (quiet_failures < 5)
        $display(
            "FAIL: outputs not quiet %s at %0t: events %b items %b sbuf %b readies %b",
            when,
            $time,
            events,
            item_valid,
            sbuf_we,
            readies
        );
      quiet_failures++;
      errors++;
    end
  endtask

  // Holds the reset for a number of edges and checks the outputs after each.
  task automatic hold_reset(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      @(negedge clk);
      check_quiet("during reset");
    end
  endtask

  // Clears what the models hold for the design, as a reset of their own.
  function automatic void flush_models();
    dma.flush();
    glb.flush();
    foreach (jobs[j]) if (!jobs[j].done) jobs[j].abandoned = 1'b1;
    issue_q.delete();
    offered = null;
    for (int s = 0; s < 3; s++) slot_job[s] = null;
    expects.delete();
    pea_due = -1;
    gpf_due = -1;
    gpf_wait_pea = 1'b0;
    flt_due = -1;
    flt_wait_items = 1'b0;
    tbk_due = -1;
    tbk_wait_items = 1'b0;
    align_items_made = 1'b0;
    wb_due_q.delete();
    wb_tres_q.delete();
    item_out_q.delete();
    items_open = 0;
    for (int r = 0; r < ROWS; r++) begin
      row_busy_left[r] = 0;
      row_read_slot[r] = 0;
    end
    last_issue_cycle = -1;
    last_issue_mode = -1;
    stall_count = 0;
    for (int h = 0; h < 2; h++) begin
      anchor_owned[h] = 1'b0;
      seq_owned[h] = 1'b0;
      ir_owned[h] = 1'b0;
      anchor_owner[h] = null;
      seq_owner[h] = null;
      ir_owner[h] = null;
    end
    wb_parity_q.delete();
    load_tile_q.delete();
    pf_job_q.delete();
    pf_addr_q.delete();
    pea_tile = null;
    gpf_tile = null;
    flt_tile = null;
    tbk_tile = null;
    cur_parity = 0;
    executing = 1'b0;
    last_load_parity = 0;
    tile_fire = 1'b0;
    item_fire = 1'b0;
  endfunction

  // Jobs handed over, a load outstanding and items inside the design.
  function automatic bit traffic_in_flight();
    int live = 0;
    int items_outside = item_out_q.size() + int'(vif.flt_seq_item_valid);
    for (int s = 0; s < 3; s++) if (slot_job[s] != null && slot_job[s] != offered) live++;
    return (live >= 2) && dma.load_pending() && (expects.size() > items_outside);
  endfunction

  // Resets the design in mid-traffic, at an edge-free point of the cycle.
  task automatic reset_in_traffic(int limit, output int reset_cycle);
    int waited = 0;
    int passes = $urandom_range(20, 1);
    while (passes > 0 && waited < limit) begin
      step();
      waited++;
      if (traffic_in_flight()) passes--;
    end
    if (!traffic_in_flight()) begin
      $display("FAIL: no point with jobs, loads and items in flight within %0d cycles", limit);
      errors++;
    end
    $display("reset at cycle %0d with %0d items inside the design", cycle,
             expects.size() - item_out_q.size() - int'(vif.flt_seq_item_valid));
    #3 vif.rst_n = 1'b0;
    idle_inputs();
    reset_cycle = cycle;
    #1 check_quiet("at the reset edge");
    hold_reset($urandom_range(6, 2));
    flush_models();
    vif.rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic step();
    @(posedge clk);
    if (vif.rst_n) begin
      dma.sample(cycle);
      glb.sample();
      sample ();
      retire();
    end
    @(negedge clk);
    if (vif.rst_n) drive();
  endtask

  task automatic wait_jobs(int count);
    int done_count;
    do begin
      step();
      done_count = 0;
      foreach (jobs[j]) if (jobs[j].done || jobs[j].abandoned) done_count++;
    end while (done_count < count);
  endtask

  // Record status and operation order of every tile.
  task automatic check_records();
    foreach (jobs[j]) begin
      if (jobs[j].abandoned) continue;
      foreach (jobs[j].tiles[k]) begin
        tile_spec tile = jobs[j].tiles[k];
        int expected_ops[$];
        if (!fits(jobs[j], tile) && tile.expect_status == REC_OK) tile.expect_status = REC_CAPACITY;
        if (tile.anchors == 0) tile.expect_status = REC_BAD_TILE;
        if (jobs[j].abort || jobs[j].pf_error || jobs[j].bad_magic) continue;
        if (tile.capacity < 2) begin
          if (tile.ops.size() != 0 || !tile.result_seen || tile.result_status != REC_TRUNCATED ||
              tile.result_code != ERR_TRUNCATED || tile.result_class != CLASS_RECORD ||
              tile.result_bytes != 0) begin
            $display(
                "FAIL: job %0d tile %0d of capacity %0d: ops %p, result %0d status %0d code %0h class %0d bytes %0d",
                jobs[j].id, k, tile.capacity, tile.ops, tile.result_seen, tile.result_status,
                tile.result_code, tile.result_class, tile.result_bytes);
            errors++;
          end
          continue;
        end
        if (tile.desc_error) begin
          if (tile.ops.size() != 0 || !tile.result_seen) begin
            $display("FAIL: job %0d tile %0d with a descriptor error", jobs[j].id, k);
            errors++;
          end
          continue;
        end
        if (tile.expect_status == REC_OK) expected_ops = '{OP_LC, OP_EDIT, OP_GC, OP_ALIGN, OP_WB};
        else expected_ops = '{OP_WB};
        if (tile.ops != expected_ops || tile.record_status != tile.expect_status ||
          !tile.result_seen) begin
          $display("FAIL: job %0d tile %0d ops %p status %0d result %0d, expected %p status %0d",
                   jobs[j].id, k, tile.ops, tile.record_status, tile.result_seen, expected_ops,
                   tile.expect_status);
          errors++;
        end
        if (tile.load_error) begin
          int code = tile.load_decerr ? ERR_RD_DECERR : ERR_RD_SLVERR;
          if (tile.record_code != code || tile.record_class != tile.load_error_class) begin
            $display("FAIL: job %0d tile %0d load error code %0h class %0d, expected %0h class %0d",
                     jobs[j].id, k, tile.record_code, tile.record_class, code,
                     tile.load_error_class);
            errors++;
          end
        end
      end
      if (jobs[j].abort) begin
        foreach (jobs[j].tiles[k]) begin
          int ops[$] = jobs[j].tiles[k].ops;
          if (ops.size() > 0 && ops[ops.size()-1] == OP_ALIGN) begin
            $display("FAIL: aborted tile %0d ended in ALIGN without RELEASE", k);
            errors++;
          end
        end
      end
    end
  endtask

  task automatic submit(job_spec job);
    write_table(job);
    jobs.push_back(job);
    issue_q.push_back(job);
  endtask

  // Tiles refused for a result capacity below the header, between tiles that
  // run. The filter and traceback models hold their EDIT and ALIGN answers, so
  // a running tile stays in Execute while the tiles behind it are loaded.
  task automatic run_refused();
    int caps[] = '{0, 64, 64, 1, 64, 0, 64, 64, 0, 1, 64, 64, 1, 64, 64};
    int next_caps[] = '{1, 64, 0, 64, 1};
    longint bin = make_bin(64);
    job_spec job = make_job(0, bin, 1, caps.size(), 4, 4, 4, 4);
    job_spec next = make_job(1, bin, 1, next_caps.size(), 4, 4, 4, 4);
    int start = cycle;
    int tiles = 0;
    int hazards = 0;
    int last_running = -1;
    foreach (caps[k]) job.tiles[k].capacity = caps[k];
    foreach (next_caps[k]) next.tiles[k].capacity = next_caps[k];
    for (int j = 0; j < 2; j++) begin
      job_spec spec = (j == 0) ? job : next;
      spec.expect_status = JOB_TILE_ERRORS;
      spec.expect_code = ERR_TRUNCATED;
      spec.expect_class = CLASS_RECORD;
      tiles += spec.tiles.size();
    end

    // Every tile takes the next parity, so a running tile shares the parity of
    // the running tile before it across an odd number of refused tiles. It
    // must then wait for that tile, which is still in Execute.
    for (int k = 0; k < caps.size() + next_caps.size(); k++) begin
      int capacity = (k < caps.size()) ? caps[k] : next_caps[k-caps.size()];
      if (capacity < 2) continue;
      if (last_running >= 0 && (k - last_running) % 2 == 0) hazards++;
      last_running = k;
    end

    phase_hold = 800;
    submit(job);
    submit(next);
    wait_jobs(2);
    phase_hold = 0;
    check_records();

    if (job.prefetches != 1 || next.prefetches != 0) begin
      $display("FAIL: prefetches %0d and %0d, expected 1 and 0", job.prefetches, next.prefetches);
      errors++;
    end
    foreach (jobs[j]) begin
      foreach (jobs[j].tiles[k]) begin
        tile_spec tile = jobs[j].tiles[k];
        if ((tile.capacity < 2) != (tile.loads_taken == 0)) begin
          $display("FAIL: job %0d tile %0d of capacity %0d took %0d loads", jobs[j].id, k,
                   tile.capacity, tile.loads_taken);
          errors++;
        end
      end
    end
    if (hazard_waits != hazards) begin
      $display("FAIL: %0d tiles behind a refused one waited for the halves of a running tile, expected %0d",
               hazard_waits, hazards);
      errors++;
    end
    if (errors == 0)
      $display("PASS: tb_hsl_seq refused ROWS=%0d, %0d jobs, %0d tiles, %0d waits, %0d cycles",
               ROWS, jobs.size(), tiles, hazard_waits, cycle - start);
    else $display("FAIL: tb_hsl_seq refused with %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_hsl_seq failed");
  endtask

  initial begin
    // Locals of this static block carry no initializers, because an
    // initializer would run at time zero before the models exist.
    job_spec a, b, c, d, e, f, g, h, m, n, r, fresh, same_old, same_new, w, x, x2, y;
    longint bin_x, bin_y, bin_z, bin_bad;
    logic [255:0] bad_header;
    longint bin_list[3];
    int reset_cycle;
    string test_name;
    mem = new();
    dma = new(vif, mem);
    glb = new(vif, mem);
    flush_models();
    idle_inputs();

    // The outputs are checked from the first edge on, because a run from a
    // random start may see no falling edge of the reset.
    vif.rst_n = 1'b0;
    hold_reset(3);
    vif.rst_n = 1'b1;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (test_name == "refused") begin
      run_refused();
      $finish;
    end else if (test_name != "all") begin
      $fatal(1, "FAIL: unknown test %s", test_name);
    end

    bin_x = make_bin(64);
    bin_y = make_bin(64);
    bin_z = make_bin(64);

    // NORMAL JOB, THEN THE SAME IMAGE WITH BAD AND OVERSIZED TILES
    a = make_job(0, bin_x, 1, 4, 4, 4, 4, 4);
    b = make_job(1, bin_x, 1, 4, 4, 4, 4, 4);
    b.tiles[0].anchors = 0;
    b.tiles[0].expect_status = REC_BAD_TILE;
    b.tiles[1].query_len = 16 * BANK_BYTES + 1000;
    b.tiles[1].expect_status = REC_CAPACITY;
    b.tiles[2].load_error = 1'b1;
    b.tiles[2].load_decerr = 1'b1;
    b.tiles[2].expect_status = REC_BUS_ERROR;
    b.tiles[3].load_error = 1'b1;
    b.tiles[3].load_error_class = CLASS_ANCHOR;
    b.tiles[3].expect_status = REC_BUS_ERROR;
    b.expect_status = JOB_TILE_ERRORS;
    // prefetch error of the next job, then a job on the first image
    c = make_job(2, bin_y, 7, 3, 4, 4, 4, 4);
    c.tiles[0].anchors = 0;
    c.tiles[1].desc_error = 1'b1;
    c.pf_error = 1'b1;
    c.expect_status = JOB_BUS_ERROR;
    d = make_job(3, bin_x, 1, 3, 4, 4, 4, 4);
    d.tiles[1].desc_error = 1'b1;
    d.expect_status = JOB_TILE_ERRORS;
    submit(a);
    submit(b);
    submit(c);
    submit(d);
    wait_jobs(4);

    if (a.prefetches != 1 || b.prefetches != 0 || c.prefetches != 1 || d.prefetches != 0) begin
      $display("FAIL: prefetches %0d %0d %0d %0d, expected 1 0 1 0", a.prefetches, b.prefetches,
               c.prefetches, d.prefetches);
      errors++;
    end
    foreach (c.tiles[k]) begin
      if (c.tiles[k].ops.size() != 0 || c.tiles[k].result_seen) begin
        $display("FAIL: tile %0d of the failed prefetch job ran or reported", k);
        errors++;
      end
    end

    mem.error_word.delete((c.bin_addr >> 5) + 5);

    // SPLIT CHANGE IS A BARRIER
    e = make_job(4, bin_x, 1, 3, 4, 4, 4, 4);
    f = make_job(5, bin_x, 1, 3, 3, 5, 4, 4);
    submit(e);
    submit(f);
    wait_jobs(6);
    if (f.first_request_cycle <= e.done_cycle) begin
      $display("FAIL: job of a new split requested at %0d before the previous job ended at %0d",
               f.first_request_cycle, e.done_cycle);
      errors++;
    end
    if (f.prefetches != 1) begin
      $display("FAIL: new split loaded its image %0d times", f.prefetches);
      errors++;
    end

    // ABORT DURING A SLOW PREFETCH, THEN A JOB ON THE SAME IMAGE
    dma.pf_latency_min = 600;
    dma.pf_latency_max = 700;
    g = make_job(6, bin_z, 3, 3, 3, 5, 4, 4);
    g.abort_on_prefetch = 1'b1;
    g.expect_status = JOB_ABORTED;
    h = make_job(7, bin_z, 3, 3, 3, 5, 4, 4);
    submit(g);
    submit(h);
    wait_jobs(8);
    dma.pf_latency_min = 40;
    dma.pf_latency_max = 200;
    if (g.prefetches != 1 || h.prefetches != 1) begin
      $display("FAIL: aborted prefetch %0d, reload by the next job %0d", g.prefetches,
               h.prefetches);
      errors++;
    end

    // ABORT IN MID-EXECUTE
    m = make_job(8, bin_z, 3, 4, 3, 5, 4, 4);
    n = make_job(9, bin_z, 3, 2, 3, 5, 4, 4);
    m.abort = 1'b1;
    m.abort_after_ops = 7;
    m.expect_status = JOB_ABORTED;
    submit(m);
    submit(n);
    wait_jobs(10);

    // RANDOM JOBS
    bin_list = '{bin_x, bin_y, bin_z};
    for (int j = 10; j < 16; j++) begin
      r = make_job(j, bin_list[$urandom_range(2)], (j == 12) ? 9 : 1, $urandom_range(4, 1), 4, 4, 4,
                   4);
      submit(r);
    end
    wait_jobs(16);

    // ABORT WHILE THE ANCHOR REQUEST WAITS, THEN A JOB ON THE SAME IMAGE
    dma.load_ready_hold = 6;
    m = make_job(16, bin_x, 1, 3, 4, 4, 4, 4);
    m.abort_on_load = 1'b1;
    m.expect_status = JOB_ABORTED;
    n = make_job(17, bin_x, 1, 2, 4, 4, 4, 4);
    submit(m);
    submit(n);
    wait_jobs(18);
    dma.load_ready_hold = 0;
    if (anchor_aborts_seen == 0) begin
      $display("FAIL: no anchor request was taken after its job's abort");
      errors++;
    end

    // RESET IN MID-TRAFFIC, THEN A FRESH JOB
    for (int j = 18; j < 21; j++) begin
      r = make_job(j, bin_x, 1, 6, 4, 4, 4, 4);
      submit(r);
    end
    dma.load_latency_min = 200;
    dma.load_latency_max = 400;
    reset_in_traffic(50000, reset_cycle);
    dma.load_latency_min = 10;
    dma.load_latency_max = 80;
    fresh = make_job(21, bin_x, 1, 3, 4, 4, 4, 4);
    submit(fresh);
    wait_jobs(jobs.size());
    if (fresh.prefetches != 1 || fresh.first_request_cycle <= reset_cycle) begin
      $display("FAIL: fresh job after reset: %0d prefetches, first request at %0d, reset at %0d",
               fresh.prefetches, fresh.first_request_cycle, reset_cycle);
      errors++;
    end
    // SAME ADDRESS, NEW GENERATION
    // The host rewrote the image in place, so the loaded half must not be reused.
    same_old = make_job(22, bin_x, 1, 1, 4, 4, 4, 4);
    submit(same_old);
    wait_jobs(jobs.size());
    same_new = make_job(23, bin_x, 2, 1, 4, 4, 4, 4);
    submit(same_new);
    wait_jobs(jobs.size());
    if (same_new.prefetches != 1) begin
      $display("FAIL: image rewritten at the same address: %0d prefetches, expected 1",
               same_new.prefetches);
      errors++;
    end

    // BAD IMAGE HEADER ON THE NEXT JOB, THEN RESULT CAPACITIES BELOW THE HEADER
    // The running job must finish its tiles while the next image fails.
    bin_bad = make_bin(64);
    bad_header = mem.host[bin_bad>>5];
    bad_header[31:0] = BIN_MAGIC ^ 32'h0000_0100;
    mem.host[bin_bad>>5] = bad_header;
    w = make_job(24, bin_x, 2, 2, 4, 4, 4, 4);
    x = make_job(25, bin_bad, 1, 3, 4, 4, 4, 4);
    x.bad_magic = 1'b1;
    x.tiles[0].anchors = 0;
    x.tiles[1].capacity = 1;
    x2 = make_job(26, bin_bad, 1, 2, 4, 4, 4, 4);
    x2.bad_magic = 1'b1;
    x2.expect_status = JOB_BAD_DESC;
    x2.expect_code = ERR_BIN_FORMAT;
    x2.expect_class = CLASS_TOPOLOGY;
    x2.tiles[0].capacity = 0;
    x.expect_status = JOB_BAD_DESC;
    x.expect_code = ERR_BIN_FORMAT;
    x.expect_class = CLASS_TOPOLOGY;
    y = make_job(27, bin_x, 1, 4, 4, 4, 4, 4);
    y.tiles[1].capacity = 1;
    y.tiles[2].capacity = 0;
    y.tiles[3].capacity = 2;
    y.expect_status = JOB_TILE_ERRORS;
    y.expect_code = ERR_TRUNCATED;
    y.expect_class = CLASS_RECORD;
    // The running job's loads are back before the next job arrives, and its
    // slow image lets the tiles that need no load come out of Load first.
    dma.pf_latency_min = 3000;
    dma.pf_latency_max = 3100;
    submit(w);
    repeat (600) step();
    submit(x);
    submit(x2);
    submit(y);
    wait_jobs(jobs.size());
    dma.pf_latency_min = 40;
    dma.pf_latency_max = 200;
    foreach (x.tiles[k]) begin
      if (x.tiles[k].ops.size() != 0 || x.tiles[k].result_seen) begin
        $display("FAIL: tile %0d of the job with a bad image header ran or reported", k);
        errors++;
      end
    end
    foreach (x2.tiles[k]) begin
      if (x2.tiles[k].ops.size() != 0 || x2.tiles[k].result_seen) begin
        $display("FAIL: tile %0d of the second job with a bad image header ran or reported", k);
        errors++;
      end
    end
    if (x.prefetches != 1 || x2.prefetches != 1) begin
      $display("FAIL: bad image header loaded %0d and %0d times, expected once per job",
               x.prefetches, x2.prefetches);
      errors++;
    end
    repeat (100) step();
    if (vif.seq_pea_mode != MODE_IDLE) begin
      $display("FAIL: array mode %0d with no tile in Execute, expected idle", vif.seq_pea_mode);
      errors++;
    end

    check_records();

    if (swaps < 3) begin
      $display("FAIL: only %0d swaps", swaps);
      errors++;
    end
    if (overlap_seen == 0) begin
      $display("FAIL: no load overlapped Execute");
      errors++;
    end
    $display("feeder: %0d and %0d back-to-back reads on the query and path ports, %0d overlap cycles",
             query_back_to_back, path_back_to_back, lane_overlap);
    if (query_back_to_back == 0 || path_back_to_back == 0 || lane_overlap == 0) begin
      $display("FAIL: the feeder never read on consecutive cycles or never overlapped two items");
      errors++;
    end
    // With 16 rows an idle row takes a waiting path over at once, so no
    // placement passes a waiting path there and only the hand-over count is
    // required.
    if (overtakes == 0 || (placed_past_bubble == 0 && ROWS <= 4)) begin
      $display("FAIL: no sequential item passed a waiting bubble path (%0d handed, %0d placed)",
               overtakes, placed_past_bubble);
      errors++;
    end
    $display("placement: %0d bubble paths ran off their block row", off_block);
    if (off_block == 0) begin
      $display("FAIL: no bubble path ran off its block row");
      errors++;
    end
    if (switch_exact < 10 || items_checked < 50 || multicast_seen == 0) begin
      $display("FAIL: %0d exact mode switches, %0d items, %0d multicast writes", switch_exact,
               items_checked, multicast_seen);
      errors++;
    end
    $display("mode switches: %0d measured at 3 cycles, %0d longer (idle between tiles)",
             switch_exact, switch_other);
    if (errors == 0)
      $display(
          "PASS: tb_hsl_seq ROWS=%0d, %0d jobs, %0d items, %0d swaps",
          ROWS,
          jobs.size(),
          items_checked,
          swaps
      );
    else $display("FAIL: tb_hsl_seq with %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_hsl_seq failed");
    $finish;
  end
endmodule

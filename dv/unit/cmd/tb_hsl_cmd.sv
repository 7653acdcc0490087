// Register port, rings, job slots, abort and fatal paths of hsl_cmd.
`timescale 1ns / 1ps

interface hsl_cmd_tb_if (
    input logic clk
);
  logic             rst_n;
  logic [     11:0] awaddr;
  logic             awvalid;
  logic             awready;
  logic [     31:0] wdata;
  logic [      3:0] wstrb;
  logic             wvalid;
  logic             wready;
  logic [      1:0] bresp;
  logic             bvalid;
  logic             bready;
  logic [     11:0] araddr;
  logic             arvalid;
  logic             arready;
  logic [     31:0] rdata;
  logic [      1:0] rresp;
  logic             rvalid;
  logic             rready;
  logic             irq;
  logic             rd_req_valid;
  logic             rd_req_ready;
  logic [     89:0] rd_req;
  logic             rd_valid;
  logic             rd_ready;
  logic [    255:0] rd_data;
  logic [      1:0] rd_resp;
  logic             rd_last;
  logic             wr_req_valid;
  logic             wr_req_ready;
  logic [     89:0] wr_req;
  logic [    255:0] wr_data;
  logic             wr_done_valid;
  logic             wr_done_ready;
  logic [     11:0] wr_done;
  logic [3*528-1:0] job_ctx;
  logic [      2:0] job_live;
  logic             job_valid;
  logic             job_ready;
  logic [      1:0] job_slot;
  logic [      2:0] job_abort;
  logic             tile_valid;
  logic             tile_ready;
  logic [     69:0] tile;
  logic             jres_valid;
  logic             jres_ready;
  logic [     21:0] jres;
  logic [      5:0] prf_index;
  logic [     63:0] prf_value;
  logic             prf_clear;
  logic             prf_freeze;
  logic             prf_job_done;
  logic             prf_cq_full;
endinterface

package hsl_cmd_tb_pkg;

  // Codes and fields written from the interface specification.
  localparam bit [11:0] REG_ID = 12'h000, REG_BUILD = 12'h004, REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C, REG_IRQ_STATUS = 12'h010, REG_IRQ_ENABLE = 12'h014;
  localparam bit [11:0] REG_FATAL = 12'h018, REG_SQ_BASE_LO = 12'h020, REG_SQ_BASE_HI = 12'h024;
  localparam bit [11:0] REG_SQ_SIZE = 12'h028, REG_SQ_TAIL = 12'h02C, REG_SQ_HEAD = 12'h030;
  localparam bit [11:0] REG_CQ_BASE_LO = 12'h040, REG_CQ_BASE_HI = 12'h044, REG_CQ_SIZE = 12'h048;
  localparam bit [11:0] REG_CQ_HEAD = 12'h04C, REG_CQ_TAIL = 12'h050, REG_ABORT = 12'h060;
  localparam bit [11:0] REG_ABORT_STATUS = 12'h064, REG_PRF_CTRL = 12'h070, REG_PRF_BASE = 12'h100;

  localparam bit [7:0] JOB_OK = 0, JOB_TILE_ERRORS = 1, JOB_BUS_ERROR = 3, JOB_ABORTED = 4;
  localparam bit [7:0] JOB_BAD_DESC = 8;
  localparam bit [7:0] ERR_NONE = 0, ERR_K_RANGE = 1, ERR_SPLIT_SUM = 2, ERR_ZERO_SIZE = 3;
  localparam bit [7:0] ERR_BIN_SIZE = 5, ERR_KGC_RANGE = 6, ERR_ALIGN = 8, ERR_RD_SLVERR = 8'h10;
  localparam bit [7:0] ERR_PENALTY = 8'h0A;
  localparam bit [7:0] ERR_ABORTED = 8'h30;
  localparam bit [3:0] CLASS_NONE = 0, CLASS_TOPOLOGY = 5, CLASS_CHECK = 8;

  typedef enum {
    KIND_RUN,
    KIND_BAD,
    KIND_ABORT_LOCAL
  } job_kind_e;

  class cmd_job;
    rand bit   [ 31:0] tag;
    rand bit   [ 15:0] tiles;
    rand int           bad_field;
    bit        [ 11:0] index;
    bit        [511:0] desc;
    job_kind_e         kind;
    bit        [  7:0] bad_code;
    int                bin_words_max;

    constraint c_job {
      tiles inside {[1 : 6]};
      bad_field dist {
        0 := 85,
        [1 : 8] := 15
      };
    }

    // Valid fields first, then one field broken on purpose.
    function void post_randomize();
      bit [7:0] a, i, s, t;
      desc = '0;
      a = 8'($urandom_range(1, 5));
      i = 8'($urandom_range(1, 5));
      s = 8'($urandom_range(1, 4));
      t = 8'(16) - a - i - s;
      desc[31:0] = tag;
      desc[47:32] = tiles;
      desc[55:48] = 8'($urandom_range(1, 4));
      desc[63:56] = 8'($urandom_range(1, 8));
      desc[103:64] = {$urandom, 8'h00} & 40'hFF_FFFF_FFE0;
      desc[159:128] = 32'($urandom_range(1, t * bin_words_max)) << 5;
      desc[191:160] = $urandom;
      desc[231:192] = {$urandom, 8'h40};
      desc[263:256] = a;
      desc[271:264] = i;
      desc[279:272] = s;
      desc[287:280] = t;
      desc[431:288] = {$urandom, $urandom, $urandom, $urandom, 16'h1234};
      desc[320] = 1'b1;
      desc[336] = 1'b1;
      desc[352] = 1'b1;
      kind = KIND_RUN;
      bad_code = ERR_NONE;
      case (bad_field)
        1: begin
          desc[55:48] = $urandom_range(1) ? 8'd0 : 8'($urandom_range(5, 255));
          bad_code = ERR_K_RANGE;
        end
        2: begin
          desc[63:56] = $urandom_range(1) ? 8'd0 : 8'($urandom_range(9, 255));
          bad_code = ERR_KGC_RANGE;
        end
        3: begin
          if ($urandom_range(1)) desc[271:264] = 8'd0;
          else desc[287:280] = t + 8'd1;
          bad_code = ERR_SPLIT_SUM;
        end
        4: begin
          if ($urandom_range(1)) desc[47:32] = 16'd0;
          else desc[159:128] = 32'd0;
          bad_code = ERR_ZERO_SIZE;
        end
        5: begin
          case ($urandom_range(
              2
          ))
            0: desc[64+:5] = 5'($urandom_range(1, 31));
            1: desc[192+:5] = 5'($urandom_range(1, 31));
            default: desc[128+:5] = 5'($urandom_range(1, 31));
          endcase
          bad_code = ERR_ALIGN;
        end
        6: begin
          desc[159:128] = 32'(t * bin_words_max + $urandom_range(1, 100)) << 5;
          bad_code = ERR_BIN_SIZE;
        end
        8: begin
          case ($urandom_range(
              2
          ))
            0: desc[327:320] = 8'd0;
            1: desc[343:336] = 8'd0;
            default: desc[359:352] = 8'd0;
          endcase
          // A zero penalty ranks before an address fault.
          if ($urandom_range(1)) desc[64+:5] = 5'd8;
          bad_code = ERR_PENALTY;
        end
        7: begin
          // Two faults, the earlier code in the check order wins.
          desc[55:48] = 8'd0;
          desc[63:56] = 8'd0;
          bad_code = ERR_K_RANGE;
        end
        default: ;
      endcase
      if (bad_code != ERR_NONE) kind = KIND_BAD;
    endfunction
  endclass

  // Outcome of one job as reported by the sequencer model.
  class seq_report;
    bit [31:0] tag;
    int        tile_index [$];
    bit [ 7:0] tile_status[$];
    bit [ 7:0] tile_code  [$];
    bit [ 3:0] tile_class [$];
    bit [31:0] tile_bytes [$];
    bit [ 7:0] job_status;
    bit [ 7:0] job_code;
    bit [ 3:0] job_class;
  endclass

  // Expected completion entries in submission order.
  class cmd_scoreboard;
    cmd_job           pending        [$];
    seq_report        reports[bit         [31:0]];
    bit               seen_by_seq[bit     [31:0]];
    int               errors                       = 0;
    int               checked                      = 0;
    int               position                     = 0;
    int               cq_log2                      = 1;
    bit        [39:0] cq_base;

    function void reset();
      pending.delete();
      reports.delete();
      seen_by_seq.delete();
      position = 0;
    endfunction

    function void fail(string msg);
      $display("FAIL: %s", msg);
      errors++;
    endfunction

    function bit [255:0] expected_entry(cmd_job job, bit phase);
      bit [255:0] e;
      seq_report r;
      e = '0;
      e[31:0] = job.tag;
      e[56] = phase;
      e[95:64] = 32'hFFFF_FFFF;
      e[207:192] = 16'(job.index);
      if (job.kind == KIND_BAD) begin
        e[39:32] = JOB_BAD_DESC;
        e[47:40] = job.bad_code;
        e[55:48] = CLASS_CHECK;
      end else if (job.kind == KIND_ABORT_LOCAL) begin
        e[39:32] = JOB_ABORTED;
        e[47:40] = ERR_ABORTED;
        e[55:48] = CLASS_NONE;
      end else begin
        int first;
        int failed;
        bit [31:0] bytes;
        r = reports[job.tag];
        first = -1;
        failed = 0;
        bytes = 0;
        foreach (r.tile_index[k]) begin
          bytes += r.tile_bytes[k];
          if (r.tile_status[k] != 0) begin
            failed++;
            if (first < 0 || r.tile_index[k] < r.tile_index[first]) first = k;
          end
        end
        e[127:96]  = r.tile_index.size();
        e[159:128] = failed;
        e[191:160] = bytes;
        if (first >= 0) e[95:64] = r.tile_index[first];
        if (r.job_status != JOB_OK && r.job_status != JOB_TILE_ERRORS) begin
          e[39:32] = r.job_status;
          e[47:40] = r.job_code;
          e[55:48] = r.job_class;
        end else if (failed > 0) begin
          e[39:32] = JOB_TILE_ERRORS;
          e[47:40] = r.tile_code[first];
          e[55:48] = r.tile_class[first];
        end
      end
      return e;
    endfunction

    // A completion write seen on the write client.
    function void completion_write(bit [39:0] addr, bit [255:0] data);
      cmd_job job;
      bit [39:0] expect_addr;
      bit phase;
      int slot;
      if (pending.size() == 0) begin
        fail($sformatf("completion write at %h with no job expected", addr));
        return;
      end
      job = pending.pop_front();
      slot = position % (1 << cq_log2);
      phase = ((position >> cq_log2) % 2) == 0;
      expect_addr = cq_base + 40'(32 * slot);
      if (addr !== expect_addr)
        fail($sformatf("completion address %h, expected %h", addr, expect_addr));
      if (job.kind == KIND_RUN && !reports.exists(job.tag)) begin
        fail($sformatf("completion of tag %h before its job result", job.tag));
      end else if (data !== expected_entry(job, phase)) begin
        fail($sformatf(
             "completion of tag %h index %0d\n   got %h\n  want %h",
             job.tag,
             job.index,
             data,
             expected_entry(
                 job, phase
             )
             ));
      end
      if (job.kind != KIND_RUN && seen_by_seq.exists(job.tag))
        fail($sformatf("job %h was handed to the sequencer", job.tag));
      checked++;
    endfunction

    // Advances the ring position once the B response was OKAY.
    function void completion_done();
      position++;
    endfunction
  endclass

endpackage

module tb_hsl_cmd #(
    parameter int ROWS      = 16,
    parameter int GLB_ROW_W = 10
);
  import hsl_cmd_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_cmd_tb_if vif (.clk(clk));

  // The read kill of a slot must be high whenever its sequencer abort is.
  logic [2:0] rd_kill;
  int         kill_misses = 0;

  always @(posedge clk) begin
    if (vif.rst_n && |(vif.job_abort & ~rd_kill)) kill_misses++;
  end

  hsl_cmd #(
      .ROWS     (ROWS),
      .GLB_ROW_W(GLB_ROW_W)
  ) dut (
      .clk                   (clk),
      .rst_n                 (vif.rst_n),
      .s_axil_awaddr         (vif.awaddr),
      .s_axil_awprot         (3'd0),
      .s_axil_awvalid        (vif.awvalid),
      .s_axil_awready        (vif.awready),
      .s_axil_wdata          (vif.wdata),
      .s_axil_wstrb          (vif.wstrb),
      .s_axil_wvalid         (vif.wvalid),
      .s_axil_wready         (vif.wready),
      .s_axil_bresp          (vif.bresp),
      .s_axil_bvalid         (vif.bvalid),
      .s_axil_bready         (vif.bready),
      .s_axil_araddr         (vif.araddr),
      .s_axil_arprot         (3'd0),
      .s_axil_arvalid        (vif.arvalid),
      .s_axil_arready        (vif.arready),
      .s_axil_rdata          (vif.rdata),
      .s_axil_rresp          (vif.rresp),
      .s_axil_rvalid         (vif.rvalid),
      .s_axil_rready         (vif.rready),
      .irq                   (vif.irq),
      .cmd_dma_rd_req_valid  (vif.rd_req_valid),
      .dma_cmd_rd_req_ready  (vif.rd_req_ready),
      .cmd_dma_rd_req        (vif.rd_req),
      .dma_cmd_rd_valid      (vif.rd_valid),
      .cmd_dma_rd_ready      (vif.rd_ready),
      .dma_rd_data           (vif.rd_data),
      .dma_rd_resp           (vif.rd_resp),
      .dma_rd_last           (vif.rd_last),
      .cmd_dma_wr_req_valid  (vif.wr_req_valid),
      .dma_cmd_wr_req_ready  (vif.wr_req_ready),
      .cmd_dma_wr_req        (vif.wr_req),
      .cmd_dma_wr_data       (vif.wr_data),
      .dma_cmd_wr_done_valid (vif.wr_done_valid),
      .cmd_dma_wr_done_ready (vif.wr_done_ready),
      .dma_wr_done           (vif.wr_done),
      .cmd_job_ctx           (vif.job_ctx),
      .cmd_job_live          (vif.job_live),
      .cmd_seq_job_valid     (vif.job_valid),
      .seq_cmd_job_ready     (vif.job_ready),
      .cmd_seq_job_slot      (vif.job_slot),
      .cmd_seq_abort         (vif.job_abort),
      .cmd_dma_rd_kill       (rd_kill),
      .seq_cmd_tile_valid    (vif.tile_valid),
      .cmd_seq_tile_ready    (vif.tile_ready),
      .seq_cmd_tile          (vif.tile),
      .seq_cmd_job_valid     (vif.jres_valid),
      .cmd_seq_job_done_ready(vif.jres_ready),
      .seq_cmd_job           (vif.jres),
      .cmd_prf_index         (vif.prf_index),
      .prf_cmd_value         (vif.prf_value),
      .cmd_prf_clear         (vif.prf_clear),
      .cmd_prf_freeze        (vif.prf_freeze),
      .cmd_prf_job_done      (vif.prf_job_done),
      .cmd_prf_cq_full       (vif.prf_cq_full)
  );

  // AGENTS
  class axil_agent;
    virtual hsl_cmd_tb_if        vif;
    bit                          w_busy;
    bit                          aw_done;
    bit                          w_done;
    bit                          w_finished;
    bit                   [11:0] w_addr;
    bit                   [31:0] w_data;
    bit                   [ 3:0] w_strb;
    int                          aw_delay;
    int                          w_delay;
    bit                          r_busy;
    bit                          ar_done;
    bit                          r_finished;
    bit                   [11:0] r_addr;
    bit                   [31:0] r_result;
    int                          errors      = 0;

    function new(virtual hsl_cmd_tb_if vif);
      this.vif = vif;
    endfunction

    function void reset();
      w_busy  = 0;
      r_busy  = 0;
      aw_done = 0;
      w_done  = 0;
      ar_done = 0;
    endfunction

    function void drive();
      vif.awvalid = w_busy && !aw_done && aw_delay == 0;
      vif.awaddr  = w_addr;
      vif.wvalid  = w_busy && !w_done && w_delay == 0;
      vif.wdata   = w_data;
      vif.wstrb   = w_strb;
      vif.bready  = $urandom_range(3) != 0;
      vif.arvalid = r_busy && !ar_done;
      vif.araddr  = r_addr;
      vif.rready  = $urandom_range(3) != 0;
    endfunction

    function void sample ();
      if (!vif.rst_n) return;
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (vif.bvalid && vif.bready) begin
        if (!(w_busy && aw_done && w_done)) begin
          $display("FAIL: B response without a complete write");
          errors++;
        end
        if (vif.bresp != 2'b00) begin
          $display("FAIL: bresp %0d", vif.bresp);
          errors++;
        end
        w_busy = 0;
        w_finished = 1;
      end
      if (vif.arvalid && vif.arready) ar_done = 1;
      if (vif.rvalid && vif.rready) begin
        if (!(r_busy && ar_done)) begin
          $display("FAIL: R response without a read");
          errors++;
        end
        if (vif.rresp != 2'b00) begin
          $display("FAIL: rresp %0d", vif.rresp);
          errors++;
        end
        r_result = vif.rdata;
        r_busy = 0;
        r_finished = 1;
      end
    endfunction
  endclass

  // Memory for the rings, 32 B words.
  bit [255:0] memory[bit [34:0]];

  function automatic bit [255:0] mem_read(bit [39:0] addr);
    return memory.exists(addr[39:5]) ? memory[addr[39:5]] : '0;
  endfunction

  class dma_read_agent;
    virtual hsl_cmd_tb_if vif;
    typedef struct {
      bit [255:0] data;
      bit [1:0]   resp;
      bit         last;
      int         due;
    } beat_t;
    beat_t        beats       [$];
    bit           error_armed;
    bit    [39:0] error_addr;
    int           requests         = 0;
    int           ready_pct        = 75;
    int           max_latency      = 20;
    int           errors           = 0;
    bit    [39:0] sq_base;
    int           sq_log2;
    int           expect_head;

    function new(virtual hsl_cmd_tb_if vif);
      this.vif = vif;
    endfunction

    function void reset();
      beats.delete();
      error_armed = 0;
      expect_head = 0;
    endfunction

    function void drive(int cycle);
      vif.rd_req_ready = $urandom_range(99) < ready_pct;
      vif.rd_valid = beats.size() > 0 && beats[0].due <= cycle;
      vif.rd_data = beats.size() > 0 ? beats[0].data : {8{$urandom}};
      vif.rd_resp = beats.size() > 0 ? beats[0].resp : 2'($urandom);
      vif.rd_last = beats.size() > 0 ? beats[0].last : 1'($urandom);
    endfunction

    function void sample (int cycle);
      if (!vif.rst_n) return;
      if (vif.rd_valid && vif.rd_ready) void'(beats.pop_front());
      if (vif.rd_req_valid && vif.rd_req_ready) begin
        bit [39:0] addr;
        bit [39:0] expect_addr;
        int due;
        addr = vif.rd_req[39:0];
        expect_addr = sq_base + 40'(64 * expect_head);
        if (addr !== expect_addr) begin
          $display("FAIL: fetch at %h, expected %h", addr, expect_addr);
          errors++;
        end
        expect_head = (expect_head + 1) % (1 << sq_log2);
        requests++;
        due = cycle + $urandom_range(1, max_latency);
        if (beats.size() > 0 && beats[$].due >= due) due = beats[$].due + 1;
        for (int b = 0; b < 2; b++) begin
          beat_t beat;
          beat.data = mem_read(addr + 40'(32 * b));
          beat.resp = (error_armed && addr == error_addr && b == 1) ? 2'b10 : 2'b00;
          beat.last = (b == 1);
          beat.due  = due + b * $urandom_range(0, 2);
          beats.push_back(beat);
        end
      end
    endfunction
  endclass

  class dma_write_agent;
    virtual hsl_cmd_tb_if vif;
    cmd_scoreboard sb;
    typedef struct {
      bit [1:0] resp;
      bit [1:0] slot;
      int       due;
    } done_t;
    done_t done_q[$];
    bit    error_next;
    int    ready_pct = 70;
    int    completions = 0;

    function new(virtual hsl_cmd_tb_if vif, cmd_scoreboard sb);
      this.vif = vif;
      this.sb  = sb;
    endfunction

    function void reset();
      done_q.delete();
      error_next = 0;
    endfunction

    function void drive(int cycle);
      vif.wr_req_ready = $urandom_range(99) < ready_pct;
      vif.wr_done_valid = done_q.size() > 0 && done_q[0].due <= cycle;
      vif.wr_done = done_q.size() > 0 ? {done_q[0].slot, 4'd7, done_q[0].resp, 4'd0} : 12'($urandom);
    endfunction

    function void sample (int cycle);
      if (!vif.rst_n) return;
      if (vif.wr_done_valid && vif.wr_done_ready) begin
        done_t d;
        d = done_q.pop_front();
        if (d.resp == 2'b00) begin
          sb.completion_done();
          completions++;
        end
      end
      if (vif.wr_req_valid && vif.wr_req_ready) begin
        done_t d;
        memory[vif.wr_req[39:5]] = vif.wr_data;
        sb.completion_write(vif.wr_req[39:0], vif.wr_data);
        d.resp = error_next ? 2'b10 : 2'b00;
        d.slot = vif.wr_req[69:68];
        d.due = cycle + $urandom_range(1, 25);
        error_next = 0;
        done_q.push_back(d);
      end
    endfunction
  endclass

  // Plays the sequencer: takes jobs, reports tiles and the job result.
  class seq_agent;
    virtual hsl_cmd_tb_if vif;
    cmd_scoreboard sb;
    typedef struct {
      bit [1:0]  slot;
      bit [31:0] tag;
      int        order[$];
      int        next;
      bit        prefetch_fail;
      bit        aborted;
      seq_report report;
    } run_t;
    run_t        runs             [$];
    bit          hold;
    int          ready_pct             = 60;
    int          max_gap               = 6;
    int          prefetch_fail_pct     = 10;
    int          gap;
    bit          tile_out;
    bit          job_out;
    bit   [69:0] tile_payload;
    bit   [21:0] job_payload;
    int          errors                = 0;

    function new(virtual hsl_cmd_tb_if vif, cmd_scoreboard sb);
      this.vif = vif;
      this.sb  = sb;
    endfunction

    function void reset();
      runs.delete();
      tile_out = 0;
      job_out = 0;
      gap = 0;
      hold = 0;
    endfunction

    function void drive();
      vif.job_ready = !hold && ($urandom_range(99) < ready_pct);
      vif.tile_valid = tile_out;
      vif.tile = tile_out ? tile_payload : 70'($urandom);
      vif.jres_valid = job_out;
      vif.jres = job_out ? job_payload : 22'($urandom);
    endfunction

    function void start_job(bit [1:0] slot);
      run_t run;
      bit [527:0] ctx;
      int tiles;
      ctx = vif.job_ctx[slot*528+:528];
      run.slot = slot;
      run.tag = ctx[31:0];
      tiles = ctx[47:32];
      run.report = new();
      run.report.tag = run.tag;
      run.prefetch_fail = $urandom_range(99) < prefetch_fail_pct;
      for (int t = 0; t < tiles; t++) run.order.push_back(t);
      run.order.shuffle();
      run.next = 0;
      run.aborted = 0;
      if (sb.seen_by_seq.exists(run.tag)) begin
        $display("FAIL: job %h handed twice", run.tag);
        errors++;
      end
      sb.seen_by_seq[run.tag] = 1;
      runs.push_back(run);
    endfunction

    function void sample ();
      if (!vif.rst_n) return;
      if (vif.job_valid && vif.job_ready) start_job(vif.job_slot);
      if (tile_out && vif.tile_ready) begin
        tile_out = 0;
        gap = $urandom_range(0, max_gap);
      end
      if (job_out && vif.jres_ready) begin
        run_t run;
        job_out = 0;
        run = runs.pop_front();
        sb.reports[run.tag] = run.report;
        gap = $urandom_range(0, max_gap);
      end
      if (runs.size() == 0 || tile_out || job_out) return;
      if (vif.job_abort[runs[0].slot]) runs[0].aborted = 1;
      if (gap > 0) begin
        gap--;
        return;
      end
      if (runs[0].aborted || runs[0].prefetch_fail || runs[0].next == runs[0].order.size()) begin
        bit [7:0] status;
        bit [7:0] code;
        bit [3:0] cls;
        status = JOB_OK;
        code = ERR_NONE;
        cls = CLASS_NONE;
        if (runs[0].aborted) begin
          status = JOB_ABORTED;
          code   = ERR_ABORTED;
        end else if (runs[0].prefetch_fail) begin
          status = JOB_BUS_ERROR;
          code = ERR_RD_SLVERR;
          cls = CLASS_TOPOLOGY;
        end else begin
          // like the sequencer, name the tile that failed first in time
          foreach (runs[0].report.tile_status[k]) begin
            if (status == JOB_OK && runs[0].report.tile_status[k] != 0) begin
              status = JOB_TILE_ERRORS;
              code   = runs[0].report.tile_code[k];
              cls    = runs[0].report.tile_class[k];
            end
          end
        end
        runs[0].report.job_status = status;
        runs[0].report.job_code = code;
        runs[0].report.job_class = cls;
        job_payload = {cls, code, status, runs[0].slot};
        job_out = 1;
      end else begin
        bit [7:0] status;
        bit [7:0] code;
        bit [3:0] cls;
        bit [31:0] bytes;
        int index;
        index = runs[0].order[runs[0].next];
        runs[0].next++;
        status = ($urandom_range(4) == 0) ? 8'($urandom_range(1, 7)) : 8'd0;
        code = status != 0 ? 8'($urandom_range(1, 255)) : 8'd0;
        cls = status != 0 ? 4'($urandom_range(1, 9)) : 4'd0;
        bytes = $urandom_range(0, 1 << 20);
        runs[0].report.tile_index.push_back(index);
        runs[0].report.tile_status.push_back(status);
        runs[0].report.tile_code.push_back(code);
        runs[0].report.tile_class.push_back(cls);
        runs[0].report.tile_bytes.push_back(bytes);
        tile_payload = {bytes, cls, code, status, 16'(index), runs[0].slot};
        tile_out = 1;
      end
    endfunction
  endclass

  // COUNTER SOURCE
  // Stands in for hsl_prf: the value of index n is a pattern of n and a
  // generation number that the test changes.
  bit [15:0] prf_generation = 16'h1111;
  int        prf_clear_pulses = 0;

  function automatic bit [63:0] prf_pattern(bit [5:0] index, bit [15:0] generation);
    return {8'hA5, 2'b00, index, generation, 8'h5A, 2'b00, index, ~generation};
  endfunction

  always @(posedge clk) begin
    vif.prf_value <= prf_pattern(vif.prf_index, prf_generation);
    if (vif.rst_n && vif.prf_clear) prf_clear_pulses++;
  end

  // ENVIRONMENT
  cmd_scoreboard  sb;
  axil_agent      axil;
  dma_read_agent  rd_agent;
  dma_write_agent wr_agent;
  seq_agent       seq;
  int             cycle = 0;
  int             errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Drive at the falling edge, sample just before the rising edge.
  initial begin
    sb = new();
    axil = new(vif);
    rd_agent = new(vif);
    wr_agent = new(vif, sb);
    seq = new(vif, sb);
    vif.rst_n = 1'b0;
    forever begin
      @(negedge clk);
      axil.drive();
      rd_agent.drive(cycle);
      wr_agent.drive(cycle);
      seq.drive();
      #4;
      axil.sample();
      rd_agent.sample(cycle);
      wr_agent.sample(cycle);
      seq.sample();
    end
  end

  // HOST TASKS
  bit [39:0] sq_base = 40'h12_FFFF_FF80;
  bit [39:0] cq_base = 40'h07_FFFF_FFC0;
  int        sq_log2 = 3;
  int        cq_log2 = 2;
  int        host_sq_tail;
  int        host_cq_head;
  int        consumed;
  int        next_tag = 1;
  int        irq_seen = 0;
  bit        abort_held;
  int        abort_held_index;

  task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    while (axil.w_busy) @(posedge clk);
    axil.w_addr = addr;
    axil.w_data = data;
    axil.w_strb = strb;
    axil.aw_delay = $urandom_range(0, 2);
    axil.w_delay = $urandom_range(0, 2);
    axil.aw_done = 0;
    axil.w_done = 0;
    axil.w_finished = 0;
    axil.w_busy = 1;
    while (!axil.w_finished) @(posedge clk);
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    while (axil.r_busy) @(posedge clk);
    axil.r_addr = addr;
    axil.ar_done = 0;
    axil.r_finished = 0;
    axil.r_busy = 1;
    while (!axil.r_finished) @(posedge clk);
    data = axil.r_result;
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    reg_read(addr, data);
    if (data !== value) begin
      $display("FAIL: %s: register %h read %h, expected %h", what, addr, data, value);
      errors++;
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic configure();
    host_sq_tail = 0;
    host_cq_head = 0;
    sb.cq_base = cq_base;
    sb.cq_log2 = cq_log2;
    rd_agent.sq_base = sq_base;
    rd_agent.sq_log2 = sq_log2;
    reg_write(REG_SQ_BASE_LO, sq_base[31:0]);
    reg_write(REG_SQ_BASE_HI, 32'(sq_base[39:32]));
    reg_write(REG_SQ_SIZE, sq_log2);
    reg_write(REG_CQ_BASE_LO, cq_base[31:0]);
    reg_write(REG_CQ_BASE_HI, 32'(cq_base[39:32]));
    reg_write(REG_CQ_SIZE, cq_log2);
    reg_write(REG_IRQ_ENABLE, 32'h3);
  endtask

  function automatic cmd_job new_job();
    cmd_job job;
    job = new();
    job.bin_words_max = 1 << GLB_ROW_W;
    if (!job.randomize()) begin
      $display("FAIL: randomize");
      errors++;
    end
    job.tag = next_tag++;
    job.desc[31:0] = job.tag;
    return job;
  endfunction

  function automatic cmd_job good_job();
    cmd_job job;
    do job = new_job(); while (job.kind != KIND_RUN);
    return job;
  endfunction

  // Writes the entry and rings the doorbell, one job at a time.
  task automatic submit(cmd_job job);
    bit [39:0] addr;
    job.index = 12'(host_sq_tail);
    if (abort_held && abort_held_index == host_sq_tail) begin
      job.kind   = KIND_ABORT_LOCAL;
      abort_held = 0;
    end
    addr = sq_base + 40'(64 * host_sq_tail);
    memory[addr[39:5]] = job.desc[255:0];
    memory[addr[39:5]+1] = job.desc[511:256];
    sb.pending.push_back(job);
    host_sq_tail = (host_sq_tail + 1) % (1 << sq_log2);
    reg_write(REG_SQ_TAIL, host_sq_tail);
  endtask

  function automatic bit sq_has_room(bit [31:0] head);
    return ((host_sq_tail + 1) % (1 << sq_log2)) != int'(head);
  endfunction

  // Takes every new completion entry, checking the phase bit.
  task automatic consume_all();
    bit [39:0] addr;
    bit [255:0] entry;
    bit phase;
    int taken;
    taken = 0;
    forever begin
      addr  = cq_base + 40'(32 * (host_cq_head % (1 << cq_log2)));
      entry = mem_read(addr);
      phase = ((host_cq_head >> cq_log2) % 2) == 0;
      if (entry[56] !== phase) break;
      host_cq_head++;
      consumed++;
      taken++;
    end
    if (taken > 0) begin
      reg_write(REG_IRQ_STATUS, 32'h1);
      reg_write(REG_CQ_HEAD, host_cq_head % (1 << cq_log2));
    end
  endtask

  task automatic wait_consumed(int target, int limit = 20000);
    int start;
    start = cycle;
    while (consumed < target && cycle - start < limit) begin
      wait_cycles($urandom_range(5, 60));
      consume_all();
    end
    if (consumed < target) begin
      $display("FAIL: %0d completions consumed, expected %0d", consumed, target);
      errors++;
    end
  endtask

  // The host finds an entry by its phase bit as soon as it is written, so it
  // can move CQ_HEAD past CQ_TAIL while the entry's B response is still on
  // its way. Wait for CQ_TAIL to catch up before reading the idle STATUS.
  task automatic wait_tail(int limit = 100);
    bit [31:0] tail;
    int tries;
    tries = 0;
    do begin
      reg_read(REG_CQ_TAIL, tail);
      if (int'(tail) == host_cq_head % (1 << cq_log2)) return;
      wait_cycles(5);
      tries++;
    end while (tries < limit);
    $display("FAIL: CQ_TAIL %0d never reached CQ_HEAD %0d", tail, host_cq_head % (1 << cq_log2));
    errors++;
  endtask

  int cq_full_cycles = 0;
  int job_done_pulses = 0;

  always @(posedge clk) begin
    if (vif.rst_n && vif.irq) irq_seen++;
    if (vif.rst_n && vif.prf_cq_full) cq_full_cycles++;
    if (vif.rst_n && vif.prf_job_done) job_done_pulses++;
  end

  // Resets the unit. With access_at_release, a read of ID and a write of
  // CTRL are already pending when the reset ends and must be taken at the
  // first rising edge.
  task automatic do_reset(bit access_at_release);
    bit [31:0] data;
    @(negedge clk);
    #2;
    vif.rst_n = 1'b0;
    axil.reset();
    rd_agent.reset();
    wr_agent.reset();
    seq.reset();
    sb.reset();
    memory.delete();
    abort_held = 0;
    consumed   = 0;
    wait_cycles(3);
    if (access_at_release) begin
      axil.r_addr = REG_ID;
      axil.r_finished = 0;
      axil.r_busy = 1;
      axil.w_addr = REG_CTRL;
      axil.w_data = 32'h0;
      axil.w_strb = 4'hF;
      axil.aw_delay = 0;
      axil.w_delay = 0;
      axil.w_finished = 0;
      axil.w_busy = 1;
      @(posedge clk);
      #1;
      vif.rst_n = 1'b1;
      @(posedge clk);
      #1;
      if (!axil.ar_done || !axil.aw_done || !axil.w_done) begin
        $display("FAIL: register access not taken at the first edge after reset");
        errors++;
      end
      while (!axil.r_finished || !axil.w_finished) @(posedge clk);
      if (axil.r_result !== 32'h4853_4C01) begin
        $display("FAIL: first read after reset gave %h", axil.r_result);
        errors++;
      end
    end else begin
      @(posedge clk);
      #1;
      vif.rst_n = 1'b1;
    end
  endtask

  // TESTS
  task automatic test_registers();
    bit [31:0] data;
    expect_reg(REG_ID, 32'h4853_4C01, "ID");
    expect_reg(REG_BUILD, {8'd0, 8'd32, 8'(GLB_ROW_W), 8'(ROWS)}, "BUILD");
    expect_reg(REG_CTRL, 0, "CTRL reset");
    expect_reg(REG_STATUS, 0, "STATUS reset");
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS reset");
    expect_reg(REG_SQ_SIZE, 1, "SQ_SIZE reset");
    expect_reg(REG_CQ_SIZE, 1, "CQ_SIZE reset");
    expect_reg(REG_SQ_HEAD, 0, "SQ_HEAD reset");
    expect_reg(REG_CQ_TAIL, 0, "CQ_TAIL reset");
    expect_reg(REG_FATAL, 0, "FATAL reset");
    expect_reg(REG_ABORT_STATUS, 0, "ABORT_STATUS reset");
    reg_write(REG_SQ_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(REG_SQ_BASE_LO, 32'hFFFF_FFC0, "SQ_BASE_LO alignment");
    reg_write(REG_SQ_BASE_LO, 32'h0000_0000, 4'b0010);
    expect_reg(REG_SQ_BASE_LO, 32'hFFFF_00C0, "SQ_BASE_LO byte strobe");
    reg_write(REG_CQ_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(REG_CQ_BASE_LO, 32'hFFFF_FFE0, "CQ_BASE_LO alignment");
    reg_write(REG_SQ_BASE_HI, 32'hFFFF_FFFF);
    expect_reg(REG_SQ_BASE_HI, 32'h0000_00FF, "SQ_BASE_HI width");
    reg_write(REG_SQ_TAIL, 32'h1234_5678, 4'b0001);
    expect_reg(REG_SQ_TAIL, 32'h0000_0078, "SQ_TAIL strobe");
    reg_write(REG_SQ_TAIL, 32'h0);
    reg_write(REG_ID, 32'h0);
    expect_reg(REG_ID, 32'h4853_4C01, "ID is read-only");
    reg_write(REG_SQ_HEAD, 32'h5);
    expect_reg(REG_SQ_HEAD, 0, "SQ_HEAD is read-only");
    reg_write(12'h0FC, 32'hFFFF_FFFF);
    expect_reg(12'h0FC, 0, "unmapped");
    expect_reg(REG_ABORT, 0, "ABORT reads 0");
    reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE width");
    reg_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_counter_window();
    bit [31:0] data;
    int pulses;
    prf_generation = 16'h1357;
    expect_reg(REG_PRF_BASE + 12'(8 * 5), prf_pattern(6'd5, 16'h1357) & 64'hFFFF_FFFF, "PRF_LO(5)");
    prf_generation = 16'h2468;
    expect_reg(REG_PRF_BASE + 12'(8 * 5 + 4), prf_pattern(6'd5, 16'h1357) >> 32,
               "PRF_HI(5) latched");
    expect_reg(REG_PRF_BASE + 12'(8 * 63 + 4), prf_pattern(6'd5, 16'h1357) >> 32,
               "PRF_HI latched by the last LO read");
    expect_reg(REG_PRF_BASE + 12'(8 * 63), prf_pattern(6'd63, 16'h2468) & 64'hFFFF_FFFF,
               "PRF_LO(63)");
    pulses = prf_clear_pulses;
    reg_write(REG_PRF_CTRL, 32'h1);
    wait_cycles(2);
    if (prf_clear_pulses != pulses + 1) begin
      $display("FAIL: counter clear pulsed %0d times", prf_clear_pulses - pulses);
      errors++;
    end
    expect_reg(REG_PRF_CTRL, 32'h0, "PRF_CTRL clear reads 0");
    reg_write(REG_PRF_CTRL, 32'h2);
    expect_reg(REG_PRF_CTRL, 32'h2, "PRF_CTRL freeze");
    if (!vif.prf_freeze) begin
      $display("FAIL: freeze not driven");
      errors++;
    end
    reg_write(REG_PRF_CTRL, 32'h0);
  endtask

  task automatic test_random_traffic(int jobs);
    bit [31:0] head;
    int submitted;
    int target;
    target = consumed + jobs;
    submitted = 0;
    reg_write(REG_CTRL, 32'h1);
    while (submitted < jobs) begin
      reg_read(REG_SQ_HEAD, head);
      repeat ($urandom_range(
          1, 3
      )) begin
        if (submitted < jobs && sq_has_room(head)) begin
          submit(new_job());
          submitted++;
        end
      end
      // The host is slow at times, so the completion ring fills.
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(100, 400));
      if (vif.irq || $urandom_range(1)) consume_all();
      wait_cycles($urandom_range(0, 30));
    end
    wait_consumed(target);
  endtask

  task automatic test_aborts();
    bit [31:0] data;
    cmd_job a0, a1, k0, k1, k2, m;
    int target;

    // Entry not yet fetched
    reg_write(REG_CTRL, 32'h0);
    seq.prefetch_fail_pct = 0;
    a0 = good_job();
    a1 = new_job();
    submit(a0);
    submit(a1);
    a1.kind = KIND_ABORT_LOCAL;
    reg_write(REG_ABORT, 32'h8000_0000 | 32'(a1.index));
    expect_reg(REG_ABORT_STATUS, 32'h8000_0000 | 32'(a1.index), "abort held as pending");
    target = consumed + 2;
    reg_write(REG_CTRL, 32'h1);
    wait_consumed(target);
    expect_reg(REG_ABORT_STATUS, 32'h0, "pending abort taken");

    // Fetched, not handed over
    seq.hold = 1;
    k0 = good_job();
    k1 = good_job();
    k2 = good_job();
    submit(k0);
    submit(k1);
    submit(k2);
    do begin
      wait_cycles(10);
      reg_read(REG_SQ_HEAD, data);
    end while (int'(data) != host_sq_tail);
    wait_cycles(10);
    k2.kind = KIND_ABORT_LOCAL;
    reg_write(REG_ABORT, 32'h8000_0000 | 32'(k2.index));
    reg_write(REG_ABORT, 32'h8000_0000 | 32'(k0.index));
    wait_cycles(5);
    expect_reg(REG_ABORT_STATUS, 32'h0, "no abort pending");
    if (vif.job_abort == 3'b000) begin
      $display("FAIL: abort of the presented job not passed on");
      errors++;
    end
    target   = consumed + 3;
    seq.hold = 0;
    wait_consumed(target);

    // Running job
    seq.max_gap = 200;
    m = good_job();
    m.desc[47:32] = 16'd6;
    submit(m);
    while (!sb.seen_by_seq.exists(m.tag)) wait_cycles(1);
    wait_cycles(20);
    reg_write(REG_ABORT, 32'h8000_0000 | 32'(m.index));
    target = consumed + 1;
    wait_consumed(target);
    seq.max_gap = 6;
    seq.prefetch_fail_pct = 10;
    if (!sb.reports.exists(m.tag) || sb.reports[m.tag].job_status != JOB_ABORTED) begin
      $display("FAIL: running job did not see the abort");
      errors++;
    end

    // Completed job, then a replacing abort. The slot is held until the
    // entry's B response, so the host waits for the block to go idle.
    do begin
      wait_cycles(5);
      reg_read(REG_STATUS, data);
    end while (data[0]);
    reg_write(REG_ABORT, 32'h8000_0000 | 32'(m.index));
    expect_reg(REG_ABORT_STATUS, 32'h8000_0000 | 32'(m.index), "abort of a finished job held");
    reg_write(REG_ABORT, 32'h8000_0000 | 32'h7);
    expect_reg(REG_ABORT_STATUS, 32'h8000_0007, "new abort replaces the held one");
    abort_held = 1;
    abort_held_index = 7;
  endtask

  task automatic test_fatal_read();
    bit [31:0] data;
    cmd_job j0, j1, j2;
    int requests;
    configure();
    j0 = good_job();
    j1 = new_job();
    j2 = new_job();
    rd_agent.error_armed = 1;
    rd_agent.error_addr = sq_base + 40'(64 * 1);
    submit(j0);
    submit(j1);
    submit(j2);
    reg_write(REG_CTRL, 32'h1);
    wait_consumed(1);
    do begin
      wait_cycles(10);
      reg_read(REG_STATUS, data);
    end while (!data[1]);
    expect_reg(REG_FATAL, 32'h1, "fatal code for a submission read");
    expect_reg(REG_SQ_HEAD, 32'h1, "SQ_HEAD stays on the failed entry");
    reg_write(REG_IRQ_STATUS, 32'h3);
    expect_reg(REG_IRQ_STATUS, 32'h2, "FATAL interrupt cannot be cleared");
    wait_cycles(2);
    if (!vif.irq) begin
      $display("FAIL: irq low with a fatal error enabled");
      errors++;
    end
    requests = rd_agent.requests;
    wait_cycles(300);
    if (rd_agent.requests != requests) begin
      $display("FAIL: fetching went on after a fatal error");
      errors++;
    end
    sb.pending.delete();
  endtask

  task automatic test_fatal_write();
    bit [31:0] data;
    cmd_job j0;
    configure();
    j0 = new_job();
    wr_agent.error_next = 1;
    submit(j0);
    reg_write(REG_CTRL, 32'h1);
    do begin
      wait_cycles(10);
      reg_read(REG_STATUS, data);
    end while (!data[1]);
    expect_reg(REG_FATAL, 32'h2, "fatal code for a completion write");
    expect_reg(REG_CQ_TAIL, 32'h0, "CQ_TAIL not advanced after a write error");
    expect_reg(REG_IRQ_STATUS, 32'h2, "FATAL interrupt without completion");
    sb.pending.delete();
  endtask

  // Reset while jobs are running, with register accesses waiting for it.
  task automatic test_reset_mid_traffic();
    seq.max_gap = 100;
    reg_write(REG_CTRL, 32'h1);
    repeat (3) submit(new_job());
    wait_cycles(300);
    do_reset(1);
    seq.max_gap = 6;
    expect_reg(REG_STATUS, 32'h0, "STATUS after reset");
    expect_reg(REG_SQ_HEAD, 32'h0, "SQ_HEAD after reset");
    expect_reg(REG_SQ_SIZE, 32'h1, "SQ_SIZE after reset");
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
  endtask

  initial begin
    wait (sb != null);
    do_reset(1);
    test_registers();
    test_counter_window();
    do_reset(0);
    configure();
    test_random_traffic(60);
    test_aborts();
    test_random_traffic(20);
    wait_tail();
    expect_reg(REG_STATUS, 32'h0, "idle after traffic");
    test_reset_mid_traffic();
    configure();
    test_random_traffic(20);
    do_reset(0);
    test_fatal_read();
    do_reset(1);
    test_fatal_write();

    errors += sb.errors + axil.errors + rd_agent.errors + seq.errors;
    if (kill_misses != 0) begin
      $display("FAIL: %0d cycles with a slot aborted and its read kill low", kill_misses);
      errors++;
    end
    if (sb.checked < 90) begin
      $display("FAIL: only %0d completions checked", sb.checked);
      errors++;
    end
    if (cq_full_cycles == 0) begin
      $display("FAIL: the completion ring never filled");
      errors++;
    end
    if (job_done_pulses != wr_agent.completions) begin
      $display("FAIL: %0d job done pulses for %0d completions", job_done_pulses,
               wr_agent.completions);
      errors++;
    end
    if (irq_seen == 0) begin
      $display("FAIL: irq never rose");
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS: tb_hsl_cmd GLB_ROW_W=%0d, %0d completions checked, %0d ring-full cycles",
          GLB_ROW_W,
          sb.checked,
          cq_full_cycles
      );
    else $error("FAIL: tb_hsl_cmd with %0d errors", errors);
    $finish;
  end

endmodule

// Performance counter events counted at unit ports, apart from hsl_prf.

package hsl_tb_prf_pkg;
  localparam int MAX_ROWS = 16;

  // COUNTS SINCE THE LAST CLEAR
  longint row_busy[MAX_ROWS];  // counters 16 to 31
  longint heap_sum;  // counter 32
  longint heap_max;  // counter 33
  longint heap_full;  // counter 34
  longint gpf_wait;  // counter 40
  longint spad_wait;  // counter 41
  longint glb_wait;  // counter 42
  longint load_wait;  // counter 43
  longint cq_full;  // cycles with the completion ring full, a bound of counter 45
  longint head_writes;  // CQ_HEAD writes, each of which may leave one more stall cycle
  longint clears;
  int gap_base;  // mode switch gaps recorded before the last clear

  // Other readings of the same events, printed when a count differs.
  longint spad_wait_any;  // any allocation waiting, not only the first of an item
  longint load_wait_open;  // load waits without the cycle of the done
  longint busy_flag_differs[MAX_ROWS];  // cycles where pea_seq_row_busy differs from the handshakes
  longint busy_flag_high_take[MAX_ROWS];  // of which the cycle an item is taken
  longint busy_flag_low_end[MAX_ROWS];  // of which the cycle an alignment item ends
  longint heap_drops;
  string load_notes[$];  // cycles where the sequencer's own load stall differs, with their state
  longint heap_errors;
  longint end_errors;

  // HANDSHAKE TALLIES SINCE RESET
  longint items_taken[MAX_ROWS];
  longint align_ends[MAX_ROWS];
  longint edit_ends[MAX_ROWS];
  longint job_results;  // job results taken by hsl_cmd from hsl_seq

  bit frozen;

  function automatic void clear();
    foreach (row_busy[r]) begin
      row_busy[r] = 0;
      busy_flag_differs[r] = 0;
      busy_flag_high_take[r] = 0;
      busy_flag_low_end[r] = 0;
    end
    heap_sum = 0;
    heap_max = 0;
    heap_full = 0;
    gpf_wait = 0;
    spad_wait = 0;
    glb_wait = 0;
    load_wait = 0;
    cq_full = 0;
    head_writes = 0;
    spad_wait_any = 0;
    load_wait_open = 0;
    heap_drops = 0;
    load_notes.delete();
    gap_base = hsl_tb_mode_pkg::gaps.size();
    clears++;
  endfunction

  function automatic void restart();
    clear();
    foreach (items_taken[r]) begin
      items_taken[r] = 0;
      align_ends[r]  = 0;
      edit_ends[r]   = 0;
    end
    job_results = 0;
    heap_errors = 0;
    end_errors = 0;
    frozen = 0;
  endfunction
endpackage

// CLEAR, FREEZE AND COMPLETION RING
// The ring is full when CQ_TAIL plus one equals CQ_HEAD. CQ_TAIL is taken from the
// OKAY completion writes and CQ_HEAD and CQ_SIZE from the register writes, each from
// the cycle after its handshake.
module hsl_tb_prf_cmd_probe (
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_prf_clear,
    input logic        cmd_prf_freeze,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic        job_result_valid,
    input logic        job_result_ready,
    input logic        wr_done_valid,
    input logic        wr_done_ready,
    input logic [ 1:0] wr_done_resp
);
  `include "hsl_regs.vh"

  logic [11:0] addresses[$];
  logic [31:0] data[$];
  int size_log2;
  int head;
  int tail;

  function automatic int entries();
    return 1 << ((size_log2 >= HSL_RING_LOG2_MIN && size_log2 <= HSL_RING_LOG2_MAX) ?
        size_log2 : HSL_RING_LOG2_MAX);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hsl_tb_prf_pkg::restart();
      addresses.delete();
      data.delete();
      size_log2 = 1;
      head = 0;
      tail = 0;
    end else begin
      if (cmd_prf_clear) hsl_tb_prf_pkg::clear();
      hsl_tb_prf_pkg::frozen = cmd_prf_freeze;
      if (!cmd_prf_freeze && (tail + 1) % entries() == head % entries()) hsl_tb_prf_pkg::cq_full++;
      if (job_result_valid && job_result_ready) hsl_tb_prf_pkg::job_results++;

      // register writes in the order of their handshakes
      if (s_axil_awvalid && s_axil_awready) addresses.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) data.push_back(s_axil_wdata);
      while (addresses.size() > 0 && data.size() > 0) begin
        automatic logic [11:0] address = addresses.pop_front();
        automatic logic [31:0] value = data.pop_front();
        if (address == HSL_REG_CQ_SIZE) size_log2 = value[3:0];
        if (address == HSL_REG_CQ_HEAD) begin
          head = value[11:0];
          hsl_tb_prf_pkg::head_writes++;
        end
      end
      if (wr_done_valid && wr_done_ready && wr_done_resp == 2'b00) tail = (tail + 1) % entries();
    end
  end
endmodule

// PE ROWS
// A row holds an item from the cycle after it takes it to the cycle it hands over its
// end, that cycle included. Alignment items end on the traceback end stream and
// edit-distance items at the result merge.
module hsl_tb_prf_row_probe #(
    parameter int ROWS = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic [ROWS-1:0] seq_pea_item_valid,
    input logic [ROWS-1:0] pea_seq_item_ready,
    input logic [ROWS-1:0] pea_tbk_end_valid,
    input logic [ROWS-1:0] tbk_pea_end_ready,
    input logic [ROWS-1:0] pea_seq_row_busy,
    input logic [ROWS-1:0] pea_spad_alloc_valid,
    input logic [ROWS-1:0] pea_spad_alloc_first,
    input logic [ROWS-1:0] spad_pea_alloc_ready
);
  always @(posedge clk) begin
    if (rst_n && !hsl_tb_prf_pkg::frozen) begin
      automatic logic [ROWS-1:0] waiting;
      waiting = pea_spad_alloc_valid & ~spad_pea_alloc_ready;
      if ((waiting & pea_spad_alloc_first) != '0) hsl_tb_prf_pkg::spad_wait++;
      if (waiting != '0) hsl_tb_prf_pkg::spad_wait_any++;
      for (int r = 0; r < ROWS; r++) begin
        automatic bit take = seq_pea_item_valid[r] && pea_seq_item_ready[r];
        automatic longint ended = hsl_tb_prf_pkg::align_ends[r] + hsl_tb_prf_pkg::edit_ends[r];
        automatic bit busy = hsl_tb_prf_pkg::items_taken[r] > ended;
        if (busy) hsl_tb_prf_pkg::row_busy[r]++;
        if (busy != pea_seq_row_busy[r]) hsl_tb_prf_pkg::busy_flag_differs[r]++;
        if (take && !busy && pea_seq_row_busy[r]) hsl_tb_prf_pkg::busy_flag_high_take[r]++;
        if (pea_tbk_end_valid[r] && tbk_pea_end_ready[r] && !pea_seq_row_busy[r])
          hsl_tb_prf_pkg::busy_flag_low_end[r]++;
      end
    end
  end

  // tallies move after every probe has sampled this edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        if (seq_pea_item_valid[r] && pea_seq_item_ready[r])
          hsl_tb_prf_pkg::items_taken[r] <= hsl_tb_prf_pkg::items_taken[r] + 1;
        if (pea_tbk_end_valid[r] && tbk_pea_end_ready[r])
          hsl_tb_prf_pkg::align_ends[r] <= hsl_tb_prf_pkg::align_ends[r] + 1;
      end
    end
  end
endmodule

module hsl_tb_prf_merge_probe #(
    parameter int N = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] in_valid,
    input logic [N-1:0] in_ready
);
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < N; r++)
      if (in_valid[r] && in_ready[r])
        hsl_tb_prf_pkg::edit_ends[r] <= hsl_tb_prf_pkg::edit_ends[r] + 1;
    end
  end
endmodule

// PATH FINDER HEAP
// Entries held in a cycle: inserts and extract-mins of earlier cycles, an insert
// into a full heap dropped, and a clear that empties the heap and wins over a
// request in its own cycle.
module hsl_tb_prf_heap_probe (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic req_valid,
    input logic req_ready,
    input logic req_extract
);
  `include "hsl_defs.vh"
  int held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held = 0;
    else begin
      if (!hsl_tb_prf_pkg::frozen) begin
        hsl_tb_prf_pkg::heap_sum += held;
        if (held > hsl_tb_prf_pkg::heap_max) hsl_tb_prf_pkg::heap_max = held;
        if (held == HSL_HEAP_DEPTH) hsl_tb_prf_pkg::heap_full++;
      end
      if (clear) held = 0;
      else if (req_valid && req_ready) begin
        if (!req_extract) begin
          if (held < HSL_HEAP_DEPTH) held++;
          else hsl_tb_prf_pkg::heap_drops++;
        end else if (held > 0) held--;
        else hsl_tb_prf_pkg::heap_errors++;
      end
    end
  end
endmodule

// GLOBAL BUFFER PORTS
module hsl_tb_prf_glb_probe #(
    parameter int PORTS = 7
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] req,
    input logic [PORTS-1:0] gnt
);
  always @(posedge clk)
    if (rst_n && !hsl_tb_prf_pkg::frozen && (req & ~gnt) != '0)
      hsl_tb_prf_pkg::glb_wait++;
endmodule

// SEQUENCER HANDSHAKES
// The path-finder wait runs from the cycle after the array's LC done to the path
// finder's LC done, that cycle included. A load waits from the first cycle its request
// is offered to the cycle of its done, both counted.
module hsl_tb_prf_seq_probe #(
    parameter logic [2:0] OP_LC = 3'd0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       pea_seq_done_valid,
    input logic       seq_pea_done_ready,
    input logic [2:0] pea_seq_done_op,
    input logic       seq_gpf_cmd_valid,
    input logic       gpf_seq_cmd_ready,
    input logic [2:0] seq_gpf_cmd_op,
    input logic       gpf_seq_done_valid,
    input logic       seq_gpf_done_ready,
    input logic       seq_dma_load_req_valid,
    input logic       dma_seq_load_req_ready,
    input logic       dma_seq_load_done_valid,
    input logic       seq_dma_load_done_ready,
    input logic       seq_load_stall
);
  logic [2:0] gpf_ops[$];
  longint array_lc_done;
  longint gpf_lc_done;
  longint loads_open;
  longint cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gpf_ops.delete();
      array_lc_done = 0;
      gpf_lc_done = 0;
      loads_open = 0;
      cycle = 0;
    end else begin
      automatic bit load_done = dma_seq_load_done_valid && seq_dma_load_done_ready;
      automatic bit load_waits = seq_dma_load_req_valid || loads_open > 0;
      cycle++;
      if (!hsl_tb_prf_pkg::frozen) begin
        if (array_lc_done > gpf_lc_done) hsl_tb_prf_pkg::gpf_wait++;
        if (load_waits) hsl_tb_prf_pkg::load_wait++;
        if (load_waits != seq_load_stall && hsl_tb_prf_pkg::load_notes.size() < 8)
          hsl_tb_prf_pkg::load_notes.push_back($sformatf(
                                               "cycle %0d: stall %0d, request %0d ready %0d, %0d open, done %0d",
                                               cycle,
                                               seq_load_stall,
                                               seq_dma_load_req_valid,
                                               dma_seq_load_req_ready,
                                               loads_open,
                                               load_done
                                               ));
        if ((seq_dma_load_req_valid && !dma_seq_load_req_ready) || loads_open > int'(load_done))
          hsl_tb_prf_pkg::load_wait_open++;
      end

      if (pea_seq_done_valid && seq_pea_done_ready && pea_seq_done_op == OP_LC) array_lc_done++;
      if (seq_gpf_cmd_valid && gpf_seq_cmd_ready) gpf_ops.push_back(seq_gpf_cmd_op);
      if (gpf_seq_done_valid && seq_gpf_done_ready) begin
        if (gpf_ops.size() == 0) hsl_tb_prf_pkg::end_errors++;
        else if (gpf_ops.pop_front() == OP_LC) gpf_lc_done++;
      end
      if (seq_dma_load_req_valid && dma_seq_load_req_ready) loads_open++;
      if (load_done) begin
        if (loads_open == 0) hsl_tb_prf_pkg::end_errors++;
        else loads_open--;
      end
    end
  end
endmodule

bind hsl_cmd hsl_tb_prf_cmd_probe u_hsl_tb_prf_cmd_probe (
    .clk             (clk),
    .rst_n           (rst_n),
    .cmd_prf_clear   (cmd_prf_clear),
    .cmd_prf_freeze  (cmd_prf_freeze),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_wdata    (s_axil_wdata),
    .job_result_valid(seq_cmd_job_valid),
    .job_result_ready(cmd_seq_job_done_ready),
    .wr_done_valid   (dma_cmd_wr_done_valid),
    .wr_done_ready   (cmd_dma_wr_done_ready),
    .wr_done_resp    (dma_wr_done[HSL_DDONE_RESP_LSB+:HSL_AXI_RESP_W])
);

bind hsl_pea hsl_tb_prf_row_probe #(
    .ROWS(ROWS)
) u_hsl_tb_prf_row_probe (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_pea_item_valid  (seq_pea_item_valid),
    .pea_seq_item_ready  (pea_seq_item_ready),
    .pea_tbk_end_valid   (pea_tbk_end_valid),
    .tbk_pea_end_ready   (tbk_pea_end_ready),
    .pea_seq_row_busy    (pea_seq_row_busy),
    .pea_spad_alloc_valid(pea_spad_alloc_valid),
    .pea_spad_alloc_first(pea_spad_alloc_first),
    .spad_pea_alloc_ready(spad_pea_alloc_ready)
);

bind hsl_pea_merge hsl_tb_prf_merge_probe #(
    .N(N)
) u_hsl_tb_prf_merge_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready)
);

bind hsl_gpf_heap hsl_tb_prf_heap_probe u_hsl_tb_prf_heap_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .req_valid  (req_valid),
    .req_ready  (req_ready),
    .req_extract(req_extract)
);

bind hsl_glb hsl_tb_prf_glb_probe #(
    .PORTS(HSL_GLB_PORTS)
) u_hsl_tb_prf_glb_probe (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .gnt  (gnt)
);

bind hsl_seq hsl_tb_prf_seq_probe #(
    .OP_LC(HSL_OP_LC)
) u_hsl_tb_prf_seq_probe (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pea_seq_done_valid     (pea_seq_done_valid),
    .seq_pea_done_ready     (seq_pea_done_ready),
    .pea_seq_done_op        (pea_seq_done_op),
    .seq_gpf_cmd_valid      (seq_gpf_cmd_valid),
    .gpf_seq_cmd_ready      (gpf_seq_cmd_ready),
    .seq_gpf_cmd_op         (seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W]),
    .gpf_seq_done_valid     (gpf_seq_done_valid),
    .seq_gpf_done_ready     (seq_gpf_done_ready),
    .seq_dma_load_req_valid (seq_dma_load_req_valid),
    .dma_seq_load_req_ready (dma_seq_load_req_ready),
    .dma_seq_load_done_valid(dma_seq_done_valid[0]),
    .seq_dma_load_done_ready(seq_dma_done_ready[0]),
    .seq_load_stall         (seq_prf_stall[HSL_PRF_STALL_DMA-HSL_PRF_STALL_BASE])
);

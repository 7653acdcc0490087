// Performance counters for traffic, row occupancy, heap use and stalls.
module hsl_prf #(
    parameter integer ROWS = 16
) (
    clk,
    rst_n,
    cmd_prf_index,
    prf_cmd_value,
    cmd_prf_clear,
    cmd_prf_freeze,
    cmd_prf_job_done,
    cmd_prf_cq_full,
    dma_prf_rd_beat,
    dma_prf_rd_class,
    dma_prf_wr_beat,
    dma_prf_wr_class,
    glb_prf_conflict,
    pea_prf_row_busy,
    pea_prf_lc_anchor,
    pea_prf_mode,
    gpf_prf_heap_occ,
    gpf_prf_heap_full,
    spad_prf_ring_wait,
    seq_prf_stall,
    seq_prf_issue,
    seq_prf_issue_mode,
    seq_prf_tile_done
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [HSL_PRF_IDX_W-1:0] cmd_prf_index;
  output wire [HSL_PRF_VALUE_W-1:0] prf_cmd_value;
  input wire cmd_prf_clear;
  input wire cmd_prf_freeze;
  input wire cmd_prf_job_done;
  input wire cmd_prf_cq_full;
  input wire dma_prf_rd_beat;
  input wire [HSL_CLASS_W-1:0] dma_prf_rd_class;
  input wire dma_prf_wr_beat;
  input wire [HSL_CLASS_W-1:0] dma_prf_wr_class;
  input wire glb_prf_conflict;
  input wire [ROWS-1:0] pea_prf_row_busy;
  input wire pea_prf_lc_anchor;
  input wire [HSL_MODE_W-1:0] pea_prf_mode;
  input wire [HSL_HEAP_OCC_W-1:0] gpf_prf_heap_occ;
  input wire gpf_prf_heap_full;
  input wire spad_prf_ring_wait;
  input wire [HSL_PRF_STALLS-1:0] seq_prf_stall;
  input wire seq_prf_issue;
  input wire [HSL_MODE_W-1:0] seq_prf_issue_mode;
  input wire seq_prf_tile_done;

  localparam integer COUNTERS = HSL_PRF_COUNTERS;
  localparam integer INC_W = HSL_PEV_W;
  localparam integer OCC_W = HSL_HEAP_OCC_W;
  localparam integer STALLS = HSL_PRF_STALLS;
  localparam integer STALL_RING_BIT = HSL_PRF_STALL_SPAD_FULL - HSL_PRF_STALL_BASE;
  localparam integer STALL_GLB_BIT = HSL_PRF_STALL_GLB - HSL_PRF_STALL_BASE;
  localparam integer STALL_CQ_BIT = HSL_PRF_STALL_CQ_FULL - HSL_PRF_STALL_BASE;
  localparam integer STALL_MODE_BIT = HSL_PRF_STALL_MODE - HSL_PRF_STALL_BASE;
  localparam [INC_W-1:0] INC_ONE = 1;
  localparam [INC_W-1:0] INC_BEAT = HSL_BEAT_BYTES[INC_W-1:0];

  // EVENT REGISTERS
  reg                   clear_q;
  reg                   freeze_q;
  reg                   job_done_q;
  reg                   rd_beat_q;
  reg [HSL_CLASS_W-1:0] rd_class_q;
  reg                   wr_beat_q;
  reg [HSL_CLASS_W-1:0] wr_class_q;
  reg [       ROWS-1:0] row_busy_q;
  reg                   lc_anchor_q;
  reg [ HSL_MODE_W-1:0] mode_q;
  reg [      OCC_W-1:0] heap_occ_q;
  reg                   heap_full_q;
  reg [     STALLS-1:0] stall_q;
  reg                   tile_done_q;
  reg                   issue_q;
  reg [ HSL_MODE_W-1:0] issue_mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q      <= 1'b0;
      freeze_q     <= 1'b0;
      job_done_q   <= 1'b0;
      rd_beat_q    <= 1'b0;
      rd_class_q   <= HSL_CLASS_NONE;
      wr_beat_q    <= 1'b0;
      wr_class_q   <= HSL_CLASS_NONE;
      row_busy_q   <= {ROWS{1'b0}};
      lc_anchor_q  <= 1'b0;
      mode_q       <= HSL_MODE_IDLE;
      heap_occ_q   <= {OCC_W{1'b0}};
      heap_full_q  <= 1'b0;
      stall_q      <= {STALLS{1'b0}};
      tile_done_q  <= 1'b0;
      issue_q      <= 1'b0;
      issue_mode_q <= HSL_MODE_IDLE;
    end else begin
      clear_q                <= cmd_prf_clear;
      freeze_q               <= cmd_prf_freeze;
      job_done_q             <= cmd_prf_job_done;
      rd_beat_q              <= dma_prf_rd_beat;
      rd_class_q             <= dma_prf_rd_class;
      wr_beat_q              <= dma_prf_wr_beat;
      wr_class_q             <= dma_prf_wr_class;
      row_busy_q             <= pea_prf_row_busy;
      lc_anchor_q            <= pea_prf_lc_anchor;
      mode_q                 <= pea_prf_mode;
      heap_occ_q             <= gpf_prf_heap_occ;
      heap_full_q            <= gpf_prf_heap_full;
      stall_q                 <= seq_prf_stall;
      stall_q[STALL_RING_BIT] <= seq_prf_stall[STALL_RING_BIT] || spad_prf_ring_wait;
      stall_q[STALL_GLB_BIT]  <= seq_prf_stall[STALL_GLB_BIT] || glb_prf_conflict;
      stall_q[STALL_CQ_BIT]   <= seq_prf_stall[STALL_CQ_BIT] || cmd_prf_cq_full;
      tile_done_q            <= seq_prf_tile_done;
      issue_q                <= seq_prf_issue;
      issue_mode_q           <= seq_prf_issue_mode;
    end
  end

  // MODE SWITCH WAITS
  // Stall cycles between two array issues count only once the second issue
  // shows that the gap was a mode switch, so they are added in one step at
  // that issue. A gap past the increment width is counted at its maximum.
  reg  [     INC_W-1:0] mode_wait_q;
  reg  [HSL_MODE_W-1:0] issue_last_q;
  reg                   issue_seen_q;

  wire                  mode_switch;

  assign mode_switch = issue_q && issue_seen_q && (issue_mode_q != issue_last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_wait_q  <= {INC_W{1'b0}};
      issue_last_q <= HSL_MODE_IDLE;
      issue_seen_q <= 1'b0;
    end else begin
      if (clear_q || issue_q) begin
        mode_wait_q <= {INC_W{1'b0}};
      end else if (stall_q[STALL_MODE_BIT] && (mode_wait_q != {INC_W{1'b1}})) begin
        mode_wait_q <= mode_wait_q + INC_ONE;
      end
      if (issue_q) begin
        issue_last_q <= issue_mode_q;
        issue_seen_q <= 1'b1;
      end
    end
  end

  // DEFINED INDICES
  function automatic is_defined;
    input integer index;
    begin
      is_defined = (index >= HSL_PRF_BYTES_BASE && index < HSL_PRF_BYTES_BASE + HSL_NUM_CLASSES) ||
          (index >= HSL_PRF_ROW_BUSY_BASE && index < HSL_PRF_ROW_BUSY_BASE + ROWS) ||
          (index >= HSL_PRF_HEAP_OCC_SUM && index <= HSL_PRF_JOBS);
    end
  endfunction

  // INCREMENTS
  wire                      row_mode;
  // Slots of unused indices are tied to zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNTERS*INC_W-1:0] inc_all;
  /* verilator lint_on UNUSEDSIGNAL */

  assign row_mode = (mode_q == HSL_MODE_ALIGN) || (mode_q == HSL_MODE_EDIT);

  genvar n;
  generate
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_inc
      localparam integer CLASS_ID = n - HSL_PRF_BYTES_BASE;
      localparam [HSL_CLASS_W-1:0] CLASS = CLASS_ID[HSL_CLASS_W-1:0];

      if (n >= HSL_PRF_BYTES_BASE && n < HSL_PRF_BYTES_BASE + HSL_NUM_CLASSES) begin : g_bytes
        wire [INC_W-1:0] rd_bytes;
        wire [INC_W-1:0] wr_bytes;
        assign rd_bytes = (rd_beat_q && rd_class_q == CLASS) ? INC_BEAT : {INC_W{1'b0}};
        assign wr_bytes = (wr_beat_q && wr_class_q == CLASS) ? INC_BEAT : {INC_W{1'b0}};
        assign inc_all[n*INC_W+:INC_W] = rd_bytes + wr_bytes;
      end else if (n >= HSL_PRF_ROW_BUSY_BASE && n < HSL_PRF_ROW_BUSY_BASE + ROWS) begin : g_row
        assign inc_all[n*INC_W+:INC_W] = {
          {(INC_W - 1) {1'b0}}, row_busy_q[n-HSL_PRF_ROW_BUSY_BASE] && row_mode
        };
      end else if (n == HSL_PRF_HEAP_OCC_SUM) begin : g_occ
        assign inc_all[n*INC_W+:INC_W] = {{(INC_W - OCC_W) {1'b0}}, heap_occ_q};
      end else if (n == HSL_PRF_HEAP_FULL_CYCLES) begin : g_full
        assign inc_all[n*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, heap_full_q};
      end else if (n == HSL_PRF_CYCLES) begin : g_cycles
        assign inc_all[n*INC_W+:INC_W] = INC_ONE;
      end else if (n == HSL_PRF_LC_ANCHORS) begin : g_anchors
        assign inc_all[n*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, lc_anchor_q};
      end else if (n == HSL_PRF_LC_CYCLES) begin : g_lc
        assign inc_all[n*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, mode_q == HSL_MODE_CHAIN};
      end else if (n == HSL_PRF_ALIGN_CYCLES) begin : g_align
        assign inc_all[n*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, mode_q == HSL_MODE_ALIGN};
      end else if (n == HSL_PRF_EDIT_CYCLES) begin : g_edit
        assign inc_all[n*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, mode_q == HSL_MODE_EDIT};
      end else if (n == HSL_PRF_STALL_MODE) begin : g_mode_wait
        assign inc_all[n*INC_W+:INC_W] = mode_switch ? mode_wait_q : {INC_W{1'b0}};
      end else if (n >= HSL_PRF_STALL_BASE && n < HSL_PRF_STALL_BASE + STALLS) begin : g_stall
        assign inc_all[n*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, stall_q[n-HSL_PRF_STALL_BASE]};
      end else if (n == HSL_PRF_TILES) begin : g_tiles
        assign inc_all[n*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, tile_done_q};
      end else if (n == HSL_PRF_JOBS) begin : g_jobs
        assign inc_all[n*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, job_done_q};
      end else begin : g_none
        assign inc_all[n*INC_W+:INC_W] = {INC_W{1'b0}};
      end
    end
  endgenerate

  // COUNTERS
  wire [COUNTERS*16-1:0] low_all;
  wire [   COUNTERS-1:0] carry_all;
  wire [COUNTERS*48-1:0] high_all;

  generate
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_counter
      if (n == HSL_PRF_HEAP_OCC_MAX) begin : g_max
        reg [OCC_W-1:0] max_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            max_q <= {OCC_W{1'b0}};
          end else if (clear_q) begin
            max_q <= {OCC_W{1'b0}};
          end else if (!freeze_q && heap_occ_q > max_q) begin
            max_q <= heap_occ_q;
          end
        end

        assign low_all[n*16+:16]  = {{(16 - OCC_W) {1'b0}}, max_q};
        assign carry_all[n]       = 1'b0;
        assign high_all[n*48+:48] = 48'd0;
      end else if (is_defined(n)) begin : g_count
        hsl_prf_counter #(
            .INC_W(INC_W)
        ) u_counter (
            .clk     (clk),
            .rst_n   (rst_n),
            .clear   (clear_q),
            .count_en(!freeze_q),
            .inc     (inc_all[n*INC_W+:INC_W]),
            .low     (low_all[n*16+:16]),
            .carry   (carry_all[n]),
            .high    (high_all[n*48+:48])
        );
      end else begin : g_zero
        assign low_all[n*16+:16]  = 16'd0;
        assign carry_all[n]       = 1'b0;
        assign high_all[n*48+:48] = 48'd0;
      end
    end
  endgenerate

  // READ PORT
  reg [15:0] read_low_q;
  reg        read_carry_q;
  reg [47:0] read_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_low_q   <= 16'd0;
      read_carry_q <= 1'b0;
      read_high_q  <= 48'd0;
    end else begin
      read_low_q   <= low_all[cmd_prf_index*16+:16];
      read_carry_q <= carry_all[cmd_prf_index];
      read_high_q  <= high_all[cmd_prf_index*48+:48];
    end
  end

  assign prf_cmd_value = {read_high_q + {47'd0, read_carry_q}, read_low_q};

endmodule

// AXI4-Lite slave, register file, counter window and interrupt of the command unit.
module hsl_cmd_regs #(
    parameter integer ROWS      = 16,
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    ctrl_enable,
    sq_base,
    sq_mask,
    sq_tail,
    cq_base,
    cq_mask,
    cq_head,
    abort_valid,
    abort_index,
    abort_write,
    abort_write_index,
    sq_head,
    cq_tail,
    busy,
    cq_full,
    abort_pending,
    abort_pending_index,
    completion_event,
    fatal_event,
    fatal_code,
    fatal,
    cmd_prf_index,
    prf_cmd_value,
    cmd_prf_clear,
    cmd_prf_freeze
);

  `include "hsl_defs.vh"
  `include "hsl_regs.vh"

  input wire clk;
  input wire rst_n;
  // Registers are word aligned, so the byte offset bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_AXIL_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [HSL_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [HSL_AXIL_STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [HSL_AXI_RESP_W-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_AXIL_ADDR_W-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [HSL_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [HSL_AXI_RESP_W-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;
  output wire ctrl_enable;
  output wire [HSL_ADDR_W-1:HSL_SQ_ENTRY_SHIFT] sq_base;
  output wire [HSL_RING_IDX_W-1:0] sq_mask;
  output wire [HSL_RING_IDX_W-1:0] sq_tail;
  output wire [HSL_ADDR_W-1:HSL_CQ_ENTRY_SHIFT] cq_base;
  output wire [HSL_RING_IDX_W-1:0] cq_mask;
  output wire [HSL_RING_IDX_W-1:0] cq_head;
  output wire abort_valid;
  output wire [HSL_RING_IDX_W-1:0] abort_index;
  output wire abort_write;  // ABORT write decoded, a cycle ahead of abort_valid
  output wire [HSL_RING_IDX_W-1:0] abort_write_index;
  input wire [HSL_RING_IDX_W-1:0] sq_head;
  input wire [HSL_RING_IDX_W-1:0] cq_tail;
  input wire busy;
  input wire cq_full;
  input wire abort_pending;
  input wire [HSL_RING_IDX_W-1:0] abort_pending_index;
  input wire completion_event;
  input wire fatal_event;
  input wire [HSL_ERR_W-1:0] fatal_code;
  output wire fatal;
  output wire [HSL_PRF_IDX_W-1:0] cmd_prf_index;
  input wire [HSL_PRF_VALUE_W-1:0] prf_cmd_value;
  output wire cmd_prf_clear;
  output wire cmd_prf_freeze;

  localparam integer DATA_W = HSL_AXIL_DATA_W;
  localparam integer ADDR_W = HSL_AXIL_ADDR_W;
  localparam integer IDX_W = HSL_RING_IDX_W;
  localparam integer SIZE_W = 4;
  localparam [SIZE_W-1:0] SIZE_RESET = HSL_RING_LOG2_MIN[SIZE_W-1:0];
  localparam [SIZE_W-1:0] SIZE_MIN = HSL_RING_LOG2_MIN[SIZE_W-1:0];
  localparam [SIZE_W-1:0] SIZE_MAX = HSL_RING_LOG2_MAX[SIZE_W-1:0];
  localparam [7:0] BUILD_ROWS = ROWS[7:0];
  localparam [7:0] BUILD_ROW_W = GLB_ROW_W[7:0];
  localparam [7:0] BUILD_BANKS = HSL_GLB_BANKS[7:0];
  localparam [DATA_W-1:0] BUILD_VALUE = {8'd0, BUILD_BANKS, BUILD_ROW_W, BUILD_ROWS};

  // Read pipeline states
  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_INDEX = 2'd1;
  localparam [1:0] RD_VALUE = 2'd2;
  localparam [1:0] RD_RESP = 2'd3;

  // REGISTERS
  reg              enable_q;
  reg [       1:0] irq_status_q;
  reg [       1:0] irq_enable_q;
  reg              irq_q;
  reg              fatal_q;
  reg [       7:0] fatal_code_q;
  reg [      39:6] sq_base_q;
  reg [SIZE_W-1:0] sq_size_q;
  reg [ IDX_W-1:0] sq_tail_q;
  reg [      39:5] cq_base_q;
  reg [SIZE_W-1:0] cq_size_q;
  reg [ IDX_W-1:0] cq_head_q;
  reg              freeze_q;
  reg              clear_q;
  reg              abort_valid_q;
  reg [ IDX_W-1:0] abort_index_q;
  reg [ IDX_W-1:0] sq_mask_q;
  reg [ IDX_W-1:0] cq_mask_q;

  // RING MASKS
  // Sizes outside 1 to 12 are taken as 12.
  function automatic [IDX_W-1:0] ring_mask;
    input [SIZE_W-1:0] size;
    reg [SIZE_W-1:0] log2;
    begin
      if (size < SIZE_MIN || size > SIZE_MAX) begin
        log2 = SIZE_MAX;
      end else begin
        log2 = size;
      end
      ring_mask = ~({IDX_W{1'b1}} << log2);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_mask_q <= ring_mask(SIZE_RESET);
      cq_mask_q <= ring_mask(SIZE_RESET);
    end else begin
      sq_mask_q <= ring_mask(sq_size_q);
      cq_mask_q <= ring_mask(cq_size_q);
    end
  end

  // WRITE CHANNELS
  reg               aw_held_q;
  reg  [ADDR_W-1:2] aw_addr_q;
  reg               w_held_q;
  reg  [DATA_W-1:0] w_data_q;
  reg  [       3:0] w_strb_q;
  reg               bvalid_q;

  wire              aw_fire;
  wire              w_fire;
  wire              write_do;

  assign s_axil_awready = rst_n && !aw_held_q && !bvalid_q;
  assign s_axil_wready  = rst_n && !w_held_q && !bvalid_q;
  assign aw_fire        = s_axil_awvalid && s_axil_awready;
  assign w_fire         = s_axil_wvalid && s_axil_wready;
  assign write_do       = aw_held_q && w_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      bvalid_q  <= 1'b0;
    end else begin
      if (write_do) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        bvalid_q  <= 1'b1;
      end else begin
        if (aw_fire) begin
          aw_held_q <= 1'b1;
        end
        if (w_fire) begin
          w_held_q <= 1'b1;
        end
        if (bvalid_q && s_axil_bready) begin
          bvalid_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr[ADDR_W-1:2];
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = HSL_RESP_OKAY;

  // WRITE DECODE
  wire [ADDR_W-1:0] write_addr;
  wire [DATA_W-1:0] byte_mask;
  wire [DATA_W-1:0] write_bits;

  assign write_addr = {aw_addr_q[ADDR_W-1:2], 2'b00};
  assign byte_mask  = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};
  assign write_bits = w_data_q & byte_mask;

  function automatic [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_bits;
    input [DATA_W-1:0] mask;
    begin
      merge = (old_value & ~mask) | new_bits;
    end
  endfunction

  wire [DATA_W-1:0] sq_base_lo_view;
  wire [DATA_W-1:0] sq_base_hi_view;
  wire [DATA_W-1:0] cq_base_lo_view;
  wire [DATA_W-1:0] cq_base_hi_view;
  wire [DATA_W-1:0] sq_base_lo_next;
  wire [DATA_W-1:0] sq_base_hi_next;
  wire [DATA_W-1:0] cq_base_lo_next;
  wire [DATA_W-1:0] cq_base_hi_next;
  wire [DATA_W-1:0] ctrl_next;
  wire [DATA_W-1:0] irq_enable_next;
  wire [DATA_W-1:0] sq_size_next;
  wire [DATA_W-1:0] sq_tail_next;
  wire [DATA_W-1:0] cq_size_next;
  wire [DATA_W-1:0] cq_head_next;
  wire [DATA_W-1:0] prf_ctrl_next;

  assign sq_base_lo_view = {sq_base_q[31:6], 6'd0};
  assign sq_base_hi_view = {24'd0, sq_base_q[39:32]};
  assign cq_base_lo_view = {cq_base_q[31:5], 5'd0};
  assign cq_base_hi_view = {24'd0, cq_base_q[39:32]};

  assign sq_base_lo_next = merge(sq_base_lo_view, write_bits, byte_mask);
  assign sq_base_hi_next = merge(sq_base_hi_view, write_bits, byte_mask);
  assign cq_base_lo_next = merge(cq_base_lo_view, write_bits, byte_mask);
  assign cq_base_hi_next = merge(cq_base_hi_view, write_bits, byte_mask);
  assign ctrl_next = merge({31'd0, enable_q}, write_bits, byte_mask);
  assign irq_enable_next = merge({30'd0, irq_enable_q}, write_bits, byte_mask);
  assign sq_size_next = merge({28'd0, sq_size_q}, write_bits, byte_mask);
  assign sq_tail_next = merge({20'd0, sq_tail_q}, write_bits, byte_mask);
  assign cq_size_next = merge({28'd0, cq_size_q}, write_bits, byte_mask);
  assign cq_head_next = merge({20'd0, cq_head_q}, write_bits, byte_mask);
  assign prf_ctrl_next = merge({30'd0, freeze_q, 1'b0}, write_bits, byte_mask);

  // Unused high bits of the merged views belong to fields that read as 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_merge_bits;
  assign unused_merge_bits = ^{sq_base_lo_next[5:0], sq_base_hi_next[31:8], cq_base_lo_next[4:0],
                               cq_base_hi_next[31:8], ctrl_next[31:1], irq_enable_next[31:2],
                               sq_size_next[31:4], sq_tail_next[31:12], cq_size_next[31:4],
                               cq_head_next[31:12], prf_ctrl_next[31:2], prf_ctrl_next[0],
                               write_bits[30:12], write_bits[31:2]};
  /* verilator lint_on UNUSEDSIGNAL */

  // REGISTER UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'b0;
      irq_enable_q  <= 2'd0;
      sq_base_q     <= 34'd0;
      sq_size_q     <= SIZE_RESET;
      sq_tail_q     <= {IDX_W{1'b0}};
      cq_base_q     <= 35'd0;
      cq_size_q     <= SIZE_RESET;
      cq_head_q     <= {IDX_W{1'b0}};
      freeze_q      <= 1'b0;
      clear_q       <= 1'b0;
      abort_valid_q <= 1'b0;
      abort_index_q <= {IDX_W{1'b0}};
    end else begin
      clear_q       <= 1'b0;
      abort_valid_q <= 1'b0;
      if (write_do) begin
        case (write_addr)
          HSL_REG_CTRL: enable_q <= ctrl_next[HSL_CTRL_ENABLE];
          HSL_REG_IRQ_ENABLE: irq_enable_q <= irq_enable_next[1:0];
          HSL_REG_SQ_BASE_LO: sq_base_q[31:6] <= sq_base_lo_next[31:6];
          HSL_REG_SQ_BASE_HI: sq_base_q[39:32] <= sq_base_hi_next[7:0];
          HSL_REG_SQ_SIZE: sq_size_q <= sq_size_next[SIZE_W-1:0];
          HSL_REG_SQ_TAIL: sq_tail_q <= sq_tail_next[IDX_W-1:0];
          HSL_REG_CQ_BASE_LO: cq_base_q[31:5] <= cq_base_lo_next[31:5];
          HSL_REG_CQ_BASE_HI: cq_base_q[39:32] <= cq_base_hi_next[7:0];
          HSL_REG_CQ_SIZE: cq_size_q <= cq_size_next[SIZE_W-1:0];
          HSL_REG_CQ_HEAD: cq_head_q <= cq_head_next[IDX_W-1:0];
          HSL_REG_ABORT: begin
            abort_valid_q <= write_bits[HSL_ABORT_PENDING];
            abort_index_q <= write_bits[IDX_W-1:0];
          end
          HSL_REG_PRF_CTRL: begin
            freeze_q <= prf_ctrl_next[HSL_PRF_CTRL_FREEZE];
            clear_q  <= write_bits[HSL_PRF_CTRL_CLEAR];
          end
          default: ;
        endcase
      end
    end
  end

  // INTERRUPT AND FATAL STATE
  wire irq_clear_write;

  assign irq_clear_write = write_do && (write_addr == HSL_REG_IRQ_STATUS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= 2'd0;
      irq_q        <= 1'b0;
      fatal_q      <= 1'b0;
      fatal_code_q <= HSL_FATAL_NONE;
    end else begin
      if (completion_event) begin
        irq_status_q[HSL_IRQ_COMPLETION] <= 1'b1;
      end else if (irq_clear_write && write_bits[HSL_IRQ_COMPLETION]) begin
        irq_status_q[HSL_IRQ_COMPLETION] <= 1'b0;
      end
      if (fatal_event) begin
        irq_status_q[HSL_IRQ_FATAL] <= 1'b1;
      end
      if (fatal_event && !fatal_q) begin
        fatal_q      <= 1'b1;
        fatal_code_q <= fatal_code;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // READ PIPELINE
  // The address is held one cycle as the counter index, and the counter
  // value arrives the cycle after, so every read takes the same three cycles.
  reg  [       1:0] rd_state_q;
  reg  [ADDR_W-1:2] ar_addr_q;
  reg  [DATA_W-1:0] rd_value_q;
  reg               rd_prf_q;
  reg               rd_prf_hi_q;
  reg  [DATA_W-1:0] prf_hi_latch_q;
  reg  [DATA_W-1:0] rdata_q;

  wire [ADDR_W-1:0] read_addr;
  wire              read_is_prf;
  reg  [DATA_W-1:0] reg_value;

  // Counter n sits at PRF_BASE + 8n, so the index is the word offset from
  // the window base.
  localparam [6:0] PRF_BASE_WORD = HSL_REG_PRF_BASE[9:3];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] prf_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prf_word       = ar_addr_q[9:3] - PRF_BASE_WORD;
  assign s_axil_arready = rst_n && (rd_state_q == RD_IDLE);
  assign read_addr      = {ar_addr_q[ADDR_W-1:2], 2'b00};
  assign read_is_prf    = (read_addr >= HSL_REG_PRF_BASE) && (read_addr <= HSL_REG_PRF_LAST);

  always @(*) begin
    case (read_addr)
      HSL_REG_ID: reg_value = HSL_ID_VALUE;
      HSL_REG_BUILD: reg_value = BUILD_VALUE;
      HSL_REG_CTRL: reg_value = {31'd0, enable_q};
      HSL_REG_STATUS: reg_value = {29'd0, cq_full, fatal_q, busy};
      HSL_REG_IRQ_STATUS: reg_value = {30'd0, irq_status_q};
      HSL_REG_IRQ_ENABLE: reg_value = {30'd0, irq_enable_q};
      HSL_REG_FATAL: reg_value = {24'd0, fatal_code_q};
      HSL_REG_SQ_BASE_LO: reg_value = sq_base_lo_view;
      HSL_REG_SQ_BASE_HI: reg_value = sq_base_hi_view;
      HSL_REG_SQ_SIZE: reg_value = {28'd0, sq_size_q};
      HSL_REG_SQ_TAIL: reg_value = {20'd0, sq_tail_q};
      HSL_REG_SQ_HEAD: reg_value = {20'd0, sq_head};
      HSL_REG_CQ_BASE_LO: reg_value = cq_base_lo_view;
      HSL_REG_CQ_BASE_HI: reg_value = cq_base_hi_view;
      HSL_REG_CQ_SIZE: reg_value = {28'd0, cq_size_q};
      HSL_REG_CQ_HEAD: reg_value = {20'd0, cq_head_q};
      HSL_REG_CQ_TAIL: reg_value = {20'd0, cq_tail};
      HSL_REG_ABORT_STATUS:
      reg_value = {abort_pending, 19'd0, abort_pending ? abort_pending_index : 12'd0};
      HSL_REG_PRF_CTRL: reg_value = {30'd0, freeze_q, 1'b0};
      default: reg_value = {DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q     <= RD_IDLE;
      prf_hi_latch_q <= {DATA_W{1'b0}};
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (s_axil_arvalid) begin
            rd_state_q <= RD_INDEX;
          end
        end
        RD_INDEX: rd_state_q <= RD_VALUE;
        RD_VALUE: begin
          rd_state_q <= RD_RESP;
          if (rd_prf_q && !rd_prf_hi_q) begin
            prf_hi_latch_q <= prf_cmd_value[63:32];
          end
        end
        default: begin
          if (s_axil_rready) begin
            rd_state_q <= RD_IDLE;
          end
        end
      endcase
    end
  end

  // The address is reset because it also selects the counter, whose value
  // must be known before the first read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_addr_q <= {(ADDR_W - 2) {1'b0}};
    end else if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_q <= s_axil_araddr[ADDR_W-1:2];
    end
  end

  always @(posedge clk) begin
    if (rd_state_q == RD_INDEX) begin
      rd_value_q  <= reg_value;
      rd_prf_q    <= read_is_prf;
      rd_prf_hi_q <= read_addr[2];
    end
    if (rd_state_q == RD_VALUE) begin
      if (!rd_prf_q) begin
        rdata_q <= rd_value_q;
      end else if (rd_prf_hi_q) begin
        rdata_q <= prf_hi_latch_q;
      end else begin
        rdata_q <= prf_cmd_value[31:0];
      end
    end
  end

  assign s_axil_rvalid  = (rd_state_q == RD_RESP);
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = HSL_RESP_OKAY;

  // OUTPUTS
  assign irq            = irq_q;
  assign ctrl_enable    = enable_q;
  assign sq_base        = sq_base_q;
  assign sq_mask        = sq_mask_q;
  assign sq_tail        = sq_tail_q & sq_mask_q;
  assign cq_base        = cq_base_q;
  assign cq_mask        = cq_mask_q;
  assign cq_head        = cq_head_q & cq_mask_q;
  assign abort_valid    = abort_valid_q;
  assign abort_index    = abort_index_q;
  assign abort_write    = write_do && (write_addr == HSL_REG_ABORT) && write_bits[HSL_ABORT_PENDING];
  assign abort_write_index = write_bits[IDX_W-1:0];
  assign fatal          = fatal_q;
  assign cmd_prf_index  = prf_word[HSL_PRF_IDX_W-1:0];
  assign cmd_prf_clear  = clear_q;
  assign cmd_prf_freeze = freeze_q;

endmodule

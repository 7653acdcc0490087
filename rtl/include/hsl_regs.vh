// Register offsets and fields of the AXI4-Lite port.

// OFFSETS
localparam [11:0] HSL_REG_ID = 12'h000;
localparam [11:0] HSL_REG_BUILD = 12'h004;
localparam [11:0] HSL_REG_CTRL = 12'h008;
localparam [11:0] HSL_REG_STATUS = 12'h00C;
localparam [11:0] HSL_REG_IRQ_STATUS = 12'h010;
localparam [11:0] HSL_REG_IRQ_ENABLE = 12'h014;
localparam [11:0] HSL_REG_FATAL = 12'h018;
localparam [11:0] HSL_REG_SQ_BASE_LO = 12'h020;
localparam [11:0] HSL_REG_SQ_BASE_HI = 12'h024;
localparam [11:0] HSL_REG_SQ_SIZE = 12'h028;
localparam [11:0] HSL_REG_SQ_TAIL = 12'h02C;
localparam [11:0] HSL_REG_SQ_HEAD = 12'h030;
localparam [11:0] HSL_REG_CQ_BASE_LO = 12'h040;
localparam [11:0] HSL_REG_CQ_BASE_HI = 12'h044;
localparam [11:0] HSL_REG_CQ_SIZE = 12'h048;
localparam [11:0] HSL_REG_CQ_HEAD = 12'h04C;
localparam [11:0] HSL_REG_CQ_TAIL = 12'h050;
localparam [11:0] HSL_REG_ABORT = 12'h060;
localparam [11:0] HSL_REG_ABORT_STATUS = 12'h064;
localparam [11:0] HSL_REG_PRF_CTRL = 12'h070;
localparam [11:0] HSL_REG_PRF_BASE = 12'h100;
localparam [11:0] HSL_REG_PRF_LAST = 12'h2FC;

// VALUES
localparam [31:0] HSL_ID_VALUE = 32'h4853_4C01;

// CTRL
localparam integer HSL_CTRL_ENABLE = 0;

// STATUS
localparam integer HSL_STATUS_BUSY = 0;
localparam integer HSL_STATUS_FATAL = 1;
localparam integer HSL_STATUS_CQ_FULL = 2;

// IRQ_STATUS AND IRQ_ENABLE
localparam integer HSL_IRQ_COMPLETION = 0;
localparam integer HSL_IRQ_FATAL = 1;

// RING SIZES (log2 of entries)
localparam integer HSL_RING_LOG2_MIN = 1;
localparam integer HSL_RING_LOG2_MAX = 12;
localparam integer HSL_RING_IDX_W = 12;
localparam integer HSL_SQ_ENTRY_SHIFT = 6;  // 64 B submission entries
localparam integer HSL_CQ_ENTRY_SHIFT = 5;  // 32 B completion entries

// ABORT
localparam integer HSL_ABORT_PENDING = 31;

// PERFORMANCE COUNTERS (64-bit, LO at PRF_BASE + 8 n, HI at + 4)
localparam integer HSL_PRF_CTRL_CLEAR = 0;
localparam integer HSL_PRF_CTRL_FREEZE = 1;
localparam integer HSL_PRF_COUNTERS = 64;
localparam integer HSL_PRF_IDX_W = 6;
localparam integer HSL_PRF_VALUE_W = 64;
localparam integer HSL_PRF_LOW_W = 16;  // counted every cycle, the rest one cycle later
localparam integer HSL_PRF_HIGH_W = 48;
localparam integer HSL_PRF_STALLS = 6;
localparam integer HSL_PRF_BYTES_BASE = 0;  // one per request class, HSL_NUM_CLASSES entries
localparam integer HSL_PRF_ROW_BUSY_BASE = 16;  // one per PE row
localparam integer HSL_PRF_HEAP_OCC_SUM = 32;
localparam integer HSL_PRF_HEAP_OCC_MAX = 33;
localparam integer HSL_PRF_HEAP_FULL_CYCLES = 34;
localparam integer HSL_PRF_CYCLES = 35;
localparam integer HSL_PRF_LC_ANCHORS = 36;
localparam integer HSL_PRF_LC_CYCLES = 37;
localparam integer HSL_PRF_ALIGN_CYCLES = 38;
localparam integer HSL_PRF_EDIT_CYCLES = 39;
localparam integer HSL_PRF_STALL_BASE = 40;  // one per stall cause
localparam integer HSL_PRF_STALL_GPF_WAIT = 40;
localparam integer HSL_PRF_STALL_SPAD_FULL = 41;
localparam integer HSL_PRF_STALL_GLB = 42;
localparam integer HSL_PRF_STALL_DMA = 43;
localparam integer HSL_PRF_STALL_MODE = 44;
localparam integer HSL_PRF_STALL_CQ_FULL = 45;
localparam integer HSL_PRF_TILES = 46;
localparam integer HSL_PRF_JOBS = 47;

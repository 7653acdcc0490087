// Sequence buffer of a PE row and the windows of its extension lanes.

// RAM: slot, side and word of a side
localparam integer HSL_SBUF_RAM_WORDS = 64;
localparam integer HSL_SBUF_RAM_ADDR_W = 6;
localparam integer HSL_SBUF_BASE_W = 2;  // bits per base
localparam integer HSL_SBUF_POS_W = 11;  // base position within a side

// CHUNKS: two per word, two per lane window
localparam integer HSL_SBUF_CHUNK_W = 5;  // chunk index within a side
localparam integer HSL_SBUF_CHUNK_POS_W = 6;  // base within a chunk
localparam integer HSL_SBUF_CHUNK_BITS = 128;
localparam integer HSL_SBUF_WINDOW_BITS = 256;
localparam integer HSL_SBUF_OFFSET_W = 7;  // base within a window
localparam integer HSL_SBUF_UPPER_LAST = 48;  // last start in the upper chunk of a 16-base compare

// COMPARE
localparam integer HSL_EXT_BASES = 16;
localparam integer HSL_EXT_BITS = 32;
localparam integer HSL_EXT_RUN_W = 5;

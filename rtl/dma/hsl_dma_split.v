// Splits a DMA request into INCR bursts of at most eight beats within one 4 KB page.
module hsl_dma_split #(
    parameter integer META_W = 12
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_addr,
    in_beats,
    in_glb,
    in_meta,
    burst_valid,
    burst_ready,
    burst_addr,
    burst_len,
    burst_glb,
    burst_last,
    burst_meta
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  localparam integer BEATS_W = HSL_DREQ_BYTES_W - HSL_BEAT_SHIFT;
  localparam integer LEN_W = 3;
  localparam integer STEP_W = LEN_W + 1;
  localparam integer PAGE_BEAT_W = HSL_PAGE_SHIFT - HSL_BEAT_SHIFT;
  localparam integer PAGE_LOW_W = HSL_PAGE_SHIFT + 1;
  localparam integer PAGE_HIGH_W = HSL_ADDR_W - HSL_PAGE_SHIFT;
  localparam [STEP_W-1:0] MAX_STEP = HSL_MAX_BURST_BEATS[STEP_W-1:0];
  localparam integer NEAR_END = HSL_MAX_BURST_BEATS - 1;
  localparam [PAGE_BEAT_W-1:0] PAGE_NEAR_END = NEAR_END[PAGE_BEAT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [HSL_ADDR_W-1:0] in_addr;
  input wire [BEATS_W-1:0] in_beats;
  input wire [HSL_GLB_ADDR_W-1:0] in_glb;
  input wire [META_W-1:0] in_meta;
  output wire burst_valid;
  input wire burst_ready;
  output wire [HSL_ADDR_W-1:0] burst_addr;
  output wire [LEN_W-1:0] burst_len;  // beats minus one
  output wire [HSL_GLB_ADDR_W-1:0] burst_glb;
  output wire burst_last;  // last burst of the request
  output wire [META_W-1:0] burst_meta;

  // CURRENT REQUEST
  reg                       cur_valid_q;
  reg  [    HSL_ADDR_W-1:0] cur_addr_q;
  reg  [       BEATS_W-1:0] cur_beats_q;  // beats not yet issued
  reg  [HSL_GLB_ADDR_W-1:0] cur_glb_q;
  reg  [        META_W-1:0] cur_meta_q;

  // BURST SIZE
  // The complement of the beat index in the page is the page room minus one.
  wire [   PAGE_BEAT_W-1:0] page_room_m1;
  wire [        STEP_W-1:0] cap;
  wire                      beats_small;
  wire [        STEP_W-1:0] step;
  wire                      last_burst;

  assign page_room_m1 = ~cur_addr_q[HSL_PAGE_SHIFT-1:HSL_BEAT_SHIFT];
  assign cap = (page_room_m1 < PAGE_NEAR_END) ? ({1'b0, page_room_m1[LEN_W-1:0]} + 1'b1) : MAX_STEP;
  assign beats_small = (cur_beats_q[BEATS_W-1:STEP_W] == {(BEATS_W - STEP_W) {1'b0}}) &&
      (cur_beats_q[STEP_W-1:0] < cap);
  assign step = beats_small ? cur_beats_q[STEP_W-1:0] : cap;
  assign last_burst = beats_small || (cur_beats_q == {{(BEATS_W - STEP_W) {1'b0}}, cap});

  assign burst_valid = cur_valid_q;
  assign burst_addr = cur_addr_q;
  assign burst_len = step[LEN_W-1:0] - 1'b1;
  assign burst_glb = cur_glb_q;
  assign burst_last = last_burst;
  assign burst_meta = cur_meta_q;

  // NEXT ADDRESS
  // Only the page offset is added. A burst that ends on the page boundary
  // carries into the page number, which is incremented on its own.
  wire                   burst_fire;
  wire [ PAGE_LOW_W-1:0] low_next;
  wire [PAGE_HIGH_W-1:0] high_next;

  assign burst_fire = cur_valid_q && burst_ready;
  assign low_next = {1'b0, cur_addr_q[HSL_PAGE_SHIFT-1:0]} +
      {{(PAGE_LOW_W - STEP_W - HSL_BEAT_SHIFT) {1'b0}}, step, {HSL_BEAT_SHIFT{1'b0}}};
  assign high_next = cur_addr_q[HSL_ADDR_W-1:HSL_PAGE_SHIFT] +
      {{(PAGE_HIGH_W - 1) {1'b0}}, low_next[HSL_PAGE_SHIFT]};

  assign in_ready = !cur_valid_q || (burst_fire && last_burst);

  // REQUEST REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (in_valid && in_ready) begin
      cur_valid_q <= 1'b1;
    end else if (burst_fire && last_burst) begin
      cur_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      cur_addr_q  <= in_addr;
      cur_beats_q <= in_beats;
      cur_glb_q   <= in_glb;
      cur_meta_q  <= in_meta;
    end else if (burst_fire) begin
      cur_addr_q  <= {high_next, low_next[HSL_PAGE_SHIFT-1:0]};
      cur_beats_q <= cur_beats_q - {{(BEATS_W - STEP_W) {1'b0}}, step};
      cur_glb_q   <= cur_glb_q + {{(HSL_GLB_ADDR_W - STEP_W) {1'b0}}, step};
    end
  end

endmodule

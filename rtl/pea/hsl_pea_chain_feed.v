// Anchor stream from the tile's anchor half, two anchors per buffer word.
module hsl_pea_chain_feed (
    clk,
    rst_n,
    start,
    start_base,
    start_count,
    glb_req,
    glb_we,
    glb_addr,
    glb_wdata,
    glb_gnt,
    glb_rvalid,
    glb_rdata,
    anchor_valid,
    anchor,
    anchor_take
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [HSL_GLB_ADDR_W-1:0] start_base;
  input wire [HSL_ANCHOR_CNT_W-1:0] start_count;

  // GLOBAL BUFFER PORT
  output wire glb_req;
  output wire glb_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  // ANCHORS
  output wire anchor_valid;
  output wire [HSL_AN_W-1:0] anchor;
  input wire anchor_take;

  // Words in flight take HSL_GLB_RD_LAT entries. The rest covers the longest
  // wait for the anchor bank, six grants, and one word being unpacked.
  localparam integer DEPTH = HSL_GLB_RD_LAT + HSL_GLB_PORTS;
  localparam integer COUNT_W = 4;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE = 1;

  // WORD REQUESTS
  // A word is reserved from its grant until its second anchor is taken, so
  // the FIFO always has room for the read data.
  reg                req_q;
  reg  [       15:0] addr_q;
  reg  [       11:0] words_left_q;
  reg  [COUNT_W-1:0] reserved_q;
  wire               issue;
  wire               word_done;
  wire [       11:0] words_left_next;
  wire [COUNT_W-1:0] reserved_next;

  assign issue = req_q && glb_gnt;
  assign words_left_next = words_left_q - {11'b0, issue};
  assign reserved_next = reserved_q + (issue ? ONE : {COUNT_W{1'b0}}) - (word_done ? ONE : {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q        <= 1'b0;
      words_left_q <= 12'd0;
      reserved_q   <= {COUNT_W{1'b0}};
    end else if (start) begin
      req_q        <= 1'b0;
      words_left_q <= start_count[12:1] + {11'b0, start_count[0]};
      reserved_q   <= {COUNT_W{1'b0}};
    end else begin
      req_q        <= (words_left_next != 12'd0) && (reserved_next < DEPTH_COUNT);
      words_left_q <= words_left_next;
      reserved_q   <= reserved_next;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      addr_q <= start_base;
    end else if (issue) begin
      addr_q <= addr_q + 16'd1;
    end
  end

  assign glb_req   = req_q;
  assign glb_we    = 1'b0;
  assign glb_addr  = addr_q;
  assign glb_wdata = {256{1'b0}};

  // WORD FIFO
  wire               word_valid;
  wire [      255:0] word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               fifo_in_ready;  // observed by the bound checker
  wire [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hsl_fifo #(
      .WIDTH  (256),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (glb_rvalid),
      .in_ready (fifo_in_ready),
      .in_data  (glb_rdata),
      .out_valid(word_valid),
      .out_ready(word_done),
      .out_data (word),
      .count    (fifo_count)
  );

  // UNPACK
  reg         high_q;
  reg  [12:0] anchors_left_q;
  wire        last_anchor;

  assign last_anchor = (anchors_left_q == 13'd1);
  assign word_done   = anchor_take && (high_q || last_anchor);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q         <= 1'b0;
      anchors_left_q <= 13'd0;
    end else if (start) begin
      high_q         <= 1'b0;
      anchors_left_q <= start_count;
    end else if (anchor_take) begin
      high_q         <= !high_q;
      anchors_left_q <= anchors_left_q - 13'd1;
    end
  end

  assign anchor_valid = word_valid && (anchors_left_q != 13'd0);
  assign anchor = high_q ? word[255:128] : word[127:0];

endmodule

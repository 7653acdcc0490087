// Anchor links, the list walk of every kept chain and the anchor and chain lists.
module hsl_flt_links (
    clk,
    rst_n,
    start,
    link_wr_en,
    link_wr_addr,
    link_wr_data,
    chain_push,
    chain_end,
    idle,
    chain_wr_en,
    chain_wr_addr,
    chain_wr_data,
    chain_rd_en,
    chain_rd_addr,
    chain_rd_data,
    list_rd_en,
    list_rd_addr,
    list_rd_data,
    link_rd_en,
    link_rd_addr,
    link_rd_data
);

  `include "hsl_defs.vh"
  `include "hsl_flt_ir.vh"

  localparam integer AW = HSL_ANCHOR_IDX_W;
  localparam integer CW = HSL_ANCHOR_CNT_W;
  localparam integer LW = HSL_FLT_LINK_W;

  input wire clk;
  input wire rst_n;
  input wire start;

  // LINKS AND KEPT CHAINS FROM LC
  input wire link_wr_en;
  input wire [AW-1:0] link_wr_addr;
  input wire [LW-1:0] link_wr_data;
  input wire chain_push;
  input wire [AW-1:0] chain_end;
  output wire idle;

  // CHAIN LIST (back-pointer walk and chain reader of ALIGN)
  input wire chain_wr_en;
  input wire [AW-1:0] chain_wr_addr;
  input wire [AW-1:0] chain_wr_data;
  input wire chain_rd_en;
  input wire [AW-1:0] chain_rd_addr;
  output wire [AW-1:0] chain_rd_data;

  // ANCHOR LIST AND LINKS (item walk of ALIGN)
  input wire list_rd_en;
  input wire [AW-1:0] list_rd_addr;
  output wire [AW-1:0] list_rd_data;
  input wire link_rd_en;
  input wire [AW-1:0] link_rd_addr;
  output wire [LW-1:0] link_rd_data;

  localparam [CW-1:0] CW_ONE = 1;
  localparam [AW-1:0] AW_ONE = 1;

  // LINK RAM
  wire          link_read;
  wire [AW-1:0] link_read_addr;
  wire [LW-1:0] link_data;

  hsl_ram_1r1w #(
      .WIDTH(LW),
      .DEPTH(HSL_MAX_ANCHORS)
  ) u_link (
      .clk    (clk),
      .rd_en  (link_read),
      .rd_addr(link_read_addr),
      .rd_data(link_data),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data)
  );

  assign link_rd_data = link_data;

  // Links written since LC started. Results arrive in index order, so the
  // link of anchor e is in the RAM once more than e are written.
  reg [CW-1:0] written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= {CW{1'b0}};
    end else if (start) begin
      written_q <= {CW{1'b0}};
    end else if (link_wr_en) begin
      written_q <= written_q + CW_ONE;
    end
  end

  // WALK QUEUE
  // The end anchors of the kept chains are queued in the chain list, which
  // ALIGN uses only once the walk is idle. A push takes the port, and the
  // head and the entry behind it are read ahead in the other cycles.
  reg  [CW-1:0] tail_q;
  reg  [CW-1:0] ahead_q;  // next entry to read ahead
  reg           queue_read_q;
  reg           head_valid_q;
  reg  [AW-1:0] head_end_q;
  reg           second_valid_q;
  reg  [AW-1:0] second_end_q;
  wire          queue_read;
  wire [   1:0] heads_held;
  wire [AW-1:0] chain_data;

  assign heads_held = {1'b0, head_valid_q} + {1'b0, second_valid_q} + {1'b0, queue_read_q};
  assign queue_read = !chain_push && (ahead_q != tail_q) && (heads_held < 2'd2);

  // CHAIN LIST
  wire          chain_en;
  wire          chain_we;
  wire [AW-1:0] chain_addr;
  wire [AW-1:0] chain_wdata;

  assign chain_en = chain_push || queue_read || chain_wr_en || chain_rd_en;
  assign chain_we = chain_push || chain_wr_en;
  assign chain_addr = chain_push ? tail_q[AW-1:0] : queue_read ? ahead_q[AW-1:0] :
      chain_wr_en ? chain_wr_addr : chain_rd_addr;
  assign chain_wdata = chain_push ? chain_end : chain_wr_data;

  hsl_ram_1p #(
      .WIDTH(AW),
      .DEPTH(HSL_MAX_ANCHORS)
  ) u_chain_list (
      .clk  (clk),
      .en   (chain_en),
      .we   (chain_we),
      .addr (chain_addr),
      .wdata(chain_wdata),
      .rdata(chain_data)
  );

  assign chain_rd_data = chain_data;

  // LIST WALK
  // A walk step writes one anchor into the anchor list and reads that
  // anchor's link. The next address is the link RAM's output or the next
  // chain's end anchor, picked by the returned predecessor bit.
  reg           walking_q;
  reg  [AW-1:0] pos_q;
  wire          pred_valid;
  wire [AW-1:0] pred;
  wire          step;
  wire          chain_start;
  wire          walk_write;
  wire [AW-1:0] walk_pos;
  wire [AW-1:0] walk_anchor;

  assign pred_valid = link_data[HSL_FLT_LINK_PRED_VALID_BIT];
  assign pred = link_data[HSL_FLT_LINK_PRED_LSB+:AW];
  assign step = walking_q && pred_valid;
  assign chain_start = !step && head_valid_q && (written_q > {1'b0, head_end_q});
  assign walk_write = step || chain_start;
  assign walk_pos = step ? pos_q : head_end_q;
  assign walk_anchor = step ? pred : head_end_q;

  assign link_read = walk_write || link_rd_en;
  assign link_read_addr = walk_write ? walk_anchor : link_rd_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      pos_q     <= {AW{1'b0}};
    end else if (start) begin
      walking_q <= 1'b0;
    end else begin
      walking_q <= walk_write;
      if (walk_write) begin
        pos_q <= walk_pos - AW_ONE;
      end
    end
  end

  // ANCHOR LIST
  wire          list_en;
  wire [AW-1:0] list_addr;

  assign list_en   = walk_write || list_rd_en;
  assign list_addr = walk_write ? walk_pos : list_rd_addr;

  hsl_ram_1p #(
      .WIDTH(AW),
      .DEPTH(HSL_MAX_ANCHORS)
  ) u_anchor_list (
      .clk  (clk),
      .en   (list_en),
      .we   (walk_write),
      .addr (list_addr),
      .wdata(walk_anchor),
      .rdata(list_rd_data)
  );

  // QUEUE POINTERS AND HEADS
  // The read-ahead word joins behind the heads left after this cycle's start.
  reg          head_valid_next;
  reg [AW-1:0] head_end_next;
  reg          second_valid_next;
  reg [AW-1:0] second_end_next;

  always @(*) begin
    head_valid_next   = head_valid_q;
    head_end_next     = head_end_q;
    second_valid_next = second_valid_q;
    second_end_next   = second_end_q;
    if (chain_start) begin
      head_valid_next   = second_valid_q;
      head_end_next     = second_end_q;
      second_valid_next = 1'b0;
    end
    if (queue_read_q) begin
      if (!head_valid_next) begin
        head_valid_next = 1'b1;
        head_end_next   = chain_data;
      end else begin
        second_valid_next = 1'b1;
        second_end_next   = chain_data;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q         <= {CW{1'b0}};
      ahead_q        <= {CW{1'b0}};
      queue_read_q   <= 1'b0;
      head_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
    end else if (start) begin
      tail_q         <= {CW{1'b0}};
      ahead_q        <= {CW{1'b0}};
      queue_read_q   <= 1'b0;
      head_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      queue_read_q   <= queue_read;
      head_valid_q   <= head_valid_next;
      second_valid_q <= second_valid_next;
      if (chain_push) begin
        tail_q <= tail_q + CW_ONE;
      end
      if (queue_read) begin
        ahead_q <= ahead_q + CW_ONE;
      end
    end
  end

  always @(posedge clk) begin
    head_end_q   <= head_end_next;
    second_end_q <= second_end_next;
  end

  assign idle = !walking_q && !queue_read_q && !head_valid_q && !second_valid_q &&
      (ahead_q == tail_q);

endmodule

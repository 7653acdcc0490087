// Row sequence feeder with a query lane, a path lane and the sequence-buffer write port.
module hsl_seq_feed #(
    parameter integer ROWS      = 16,
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
    cmd_job_ctx,
    query_cmd_valid,
    query_cmd_ready,
    query_cmd_rows,
    query_cmd_slot,
    query_cmd_item,
    path_cmd_valid,
    path_cmd_ready,
    path_cmd_rows,
    path_cmd_slot,
    path_cmd_item,
    query_done_valid,
    query_done_rows,
    path_done_valid,
    path_done_rows,
    topo_base,
    topo_clear,
    glb_query_req,
    glb_query_we,
    glb_query_addr,
    glb_query_wdata,
    glb_query_gnt,
    glb_query_rvalid,
    glb_query_rdata,
    glb_path_req,
    glb_path_we,
    glb_path_addr,
    glb_path_wdata,
    glb_path_gnt,
    glb_path_rvalid,
    glb_path_rdata,
    seq_pea_sbuf_we,
    seq_pea_sbuf_path,
    seq_pea_sbuf_slot,
    seq_pea_sbuf_addr,
    seq_pea_sbuf_data,
    stall_glb
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;

  // COMMANDS FROM THE SCHEDULER
  input wire query_cmd_valid;
  output wire query_cmd_ready;
  input wire [ROWS-1:0] query_cmd_rows;
  input wire query_cmd_slot;
  input wire [HSL_ITEM_W-1:0] query_cmd_item;
  input wire path_cmd_valid;
  output wire path_cmd_ready;
  input wire [ROWS-1:0] path_cmd_rows;
  input wire path_cmd_slot;
  input wire [HSL_ITEM_W-1:0] path_cmd_item;
  output wire query_done_valid;
  output wire [ROWS-1:0] query_done_rows;
  output wire path_done_valid;
  output wire [ROWS-1:0] path_done_rows;

  // ACTIVE TOPOLOGY HALF
  input wire [HSL_GLB_ADDR_W-1:0] topo_base;
  input wire topo_clear;

  // GLOBAL BUFFER PORTS
  output wire glb_query_req;
  output wire glb_query_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_query_addr;
  output wire [HSL_DATA_W-1:0] glb_query_wdata;
  input wire glb_query_gnt;
  input wire glb_query_rvalid;
  input wire [HSL_DATA_W-1:0] glb_query_rdata;
  output wire glb_path_req;
  output wire glb_path_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_path_addr;
  output wire [HSL_DATA_W-1:0] glb_path_wdata;
  input wire glb_path_gnt;
  input wire glb_path_rvalid;
  input wire [HSL_DATA_W-1:0] glb_path_rdata;

  // SEQUENCE BUFFERS
  output wire [ROWS-1:0] seq_pea_sbuf_we;
  output wire seq_pea_sbuf_path;
  output wire seq_pea_sbuf_slot;
  output wire [HSL_SBUF_ADDR_W-1:0] seq_pea_sbuf_addr;
  output wire [HSL_DATA_W-1:0] seq_pea_sbuf_data;

  output wire stall_glb;

  localparam integer SLOT_SPACE = 1 << HSL_SLOT_W;
  localparam integer TAG_W = ROWS + 1;  // rows and sequence slot of an item
  localparam integer SLOT_PAD = SLOT_SPACE - HSL_NUM_SLOTS;

  // PADDED JOB CONTEXTS
  // The slot of an item indexes a copy padded to four entries, so the unused
  // slot code reads zero instead of past the end of the array.
  wire [SLOT_SPACE*HSL_JCTX_W-1:0] job_ctx_pad;

  assign job_ctx_pad = {{(SLOT_PAD * HSL_JCTX_W) {1'b0}}, cmd_job_ctx};

  // QUERY LANE
  // A lane works on the next item while the words of the last one are still
  // queued, so every word carries the rows and slot of its item.
  wire [    HSL_SLOT_W-1:0] query_job;
  wire [HSL_GLB_ADDR_W-1:0] query_area;
  wire                      query_out_valid;
  wire                      query_out_ready;
  wire [               3:0] query_out_addr;
  wire [    HSL_DATA_W-1:0] query_out_data;
  wire                      query_out_write;
  wire                      query_out_last;
  wire [         TAG_W-1:0] query_out_tag;

  assign query_job = query_cmd_item[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W];

  /* verilator lint_off PINCONNECTEMPTY */
  hsl_glb_map #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_query_map (
      .anchor_banks(job_ctx_pad[query_job*HSL_JCTX_W+HSL_JD_ANCHOR_BANKS_LSB+:HSL_JD_BANKS_W]),
      .ir_banks    (job_ctx_pad[query_job*HSL_JCTX_W+HSL_JD_IR_BANKS_LSB+:HSL_JD_BANKS_W]),
      .seq_banks   (job_ctx_pad[query_job*HSL_JCTX_W+HSL_JD_SEQ_BANKS_LSB+:HSL_JD_BANKS_W]),
      .topo_banks  (job_ctx_pad[query_job*HSL_JCTX_W+HSL_JD_TOPO_BANKS_LSB+:HSL_JD_BANKS_W]),
      .half        (query_cmd_item[HSL_ITEM_PARITY_BIT]),
      .anchor_base (),
      .anchor_words(),
      .ir_base     (),
      .ir_words    (),
      .seq_base    (query_area),
      .seq_words   (),
      .topo_base   (),
      .topo_words  (),
      .split_error ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hsl_seq_feed_lane #(
      .TAG_W(TAG_W)
  ) u_query_lane (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (query_cmd_valid),
      .cmd_ready    (query_cmd_ready),
      .cmd_topo     (1'b0),
      .cmd_use_path (1'b0),
      .cmd_path_addr({HSL_GLB_ADDR_W{1'b0}}),
      .cmd_area_base(query_area),
      .cmd_start    (query_cmd_item[HSL_ITEM_Q_START_LSB+:HSL_QPOS_W]),
      .cmd_length   (query_cmd_item[HSL_ITEM_Q_LEN_LSB+:HSL_ITEM_LEN_W]),
      .cmd_tag      ({query_cmd_rows, query_cmd_slot}),
      .topo_base    (topo_base),
      .topo_clear   (topo_clear),
      .glb_req      (glb_query_req),
      .glb_we       (glb_query_we),
      .glb_addr     (glb_query_addr),
      .glb_wdata    (glb_query_wdata),
      .glb_gnt      (glb_query_gnt),
      .glb_rvalid   (glb_query_rvalid),
      .glb_rdata    (glb_query_rdata),
      .out_valid    (query_out_valid),
      .out_ready    (query_out_ready),
      .out_addr     (query_out_addr),
      .out_data     (query_out_data),
      .out_write    (query_out_write),
      .out_last     (query_out_last),
      .out_tag      (query_out_tag)
  );

  // PATH LANE
  wire                  path_out_valid;
  wire                  path_out_ready;
  wire [           3:0] path_out_addr;
  wire [HSL_DATA_W-1:0] path_out_data;
  wire                  path_out_write;
  wire                  path_out_last;
  wire [     TAG_W-1:0] path_out_tag;

  hsl_seq_feed_lane #(
      .TAG_W(TAG_W)
  ) u_path_lane (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (path_cmd_valid),
      .cmd_ready    (path_cmd_ready),
      .cmd_topo     (1'b1),
      .cmd_use_path (path_cmd_item[HSL_ITEM_USE_PATH_BIT]),
      .cmd_path_addr(path_cmd_item[HSL_ITEM_PATH_ADDR_LSB+:HSL_GLB_ADDR_W]),
      .cmd_area_base({HSL_GLB_ADDR_W{1'b0}}),
      .cmd_start    ({8'd0, path_cmd_item[HSL_ITEM_REF_BASE_LSB+:24]}),
      .cmd_length   (path_cmd_item[HSL_ITEM_P_LEN_LSB+:HSL_ITEM_LEN_W]),
      .cmd_tag      ({path_cmd_rows, path_cmd_slot}),
      .topo_base    (topo_base),
      .topo_clear   (topo_clear),
      .glb_req      (glb_path_req),
      .glb_we       (glb_path_we),
      .glb_addr     (glb_path_addr),
      .glb_wdata    (glb_path_wdata),
      .glb_gnt      (glb_path_gnt),
      .glb_rvalid   (glb_path_rvalid),
      .glb_rdata    (glb_path_rdata),
      .out_valid    (path_out_valid),
      .out_ready    (path_out_ready),
      .out_addr     (path_out_addr),
      .out_data     (path_out_data),
      .out_write    (path_out_write),
      .out_last     (path_out_last),
      .out_tag      (path_out_tag)
  );

  // SEQUENCE BUFFER WRITE PORT
  // The lanes take turns when both have a word. An item is done when its
  // last word is written, in the same cycle as that write.
  reg                   turn_q;
  reg  [      ROWS-1:0] we_q;
  reg                   sbuf_path_q;
  reg                   sbuf_slot_q;
  reg  [           3:0] sbuf_addr_q;
  reg  [HSL_DATA_W-1:0] sbuf_data_q;
  reg                   query_done_q;
  reg                   path_done_q;
  reg  [      ROWS-1:0] done_rows_q;
  wire                  take_path;
  wire                  take_query;

  assign take_path = path_out_valid && (!query_out_valid || turn_q);
  assign take_query = query_out_valid && !take_path;
  assign path_out_ready = take_path;
  assign query_out_ready = take_query;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q       <= 1'b0;
      we_q         <= {ROWS{1'b0}};
      sbuf_path_q  <= 1'b0;
      sbuf_slot_q  <= 1'b0;
      sbuf_addr_q  <= 4'd0;
      query_done_q <= 1'b0;
      path_done_q  <= 1'b0;
      done_rows_q  <= {ROWS{1'b0}};
    end else begin
      if (query_out_valid && path_out_valid) begin
        turn_q <= !turn_q;
      end
      query_done_q <= take_query && query_out_last;
      path_done_q  <= take_path && path_out_last;
      if (take_path) begin
        we_q        <= path_out_write ? path_out_tag[1+:ROWS] : {ROWS{1'b0}};
        sbuf_path_q <= 1'b1;
        sbuf_slot_q <= path_out_tag[0];
        sbuf_addr_q <= path_out_addr;
        done_rows_q <= path_out_tag[1+:ROWS];
      end else if (take_query) begin
        we_q        <= query_out_write ? query_out_tag[1+:ROWS] : {ROWS{1'b0}};
        sbuf_path_q <= 1'b0;
        sbuf_slot_q <= query_out_tag[0];
        sbuf_addr_q <= query_out_addr;
        done_rows_q <= query_out_tag[1+:ROWS];
      end else begin
        we_q <= {ROWS{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (take_path) begin
      sbuf_data_q <= path_out_data;
    end else if (take_query) begin
      sbuf_data_q <= query_out_data;
    end
  end

  assign query_done_valid = query_done_q;
  assign query_done_rows = done_rows_q;
  assign path_done_valid = path_done_q;
  assign path_done_rows = done_rows_q;

  assign seq_pea_sbuf_we = we_q;
  assign seq_pea_sbuf_path = sbuf_path_q;
  assign seq_pea_sbuf_slot = sbuf_slot_q;
  assign seq_pea_sbuf_addr = sbuf_addr_q;
  assign seq_pea_sbuf_data = sbuf_data_q;

  assign stall_glb = (glb_query_req && !glb_query_gnt) || (glb_path_req && !glb_path_gnt);

endmodule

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
      .TAG_W(TAG_W),
      .STORE(0),
      .AHEAD(0)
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

  // PATH LANES
  // Two lanes share port 5. A path command goes to lane 0 when it can take
  // one and to lane 1 otherwise.
  localparam integer PATH_LANES = 2;

  wire [PATH_LANES-1:0] path_lane_valid;
  wire [PATH_LANES-1:0] path_lane_ready;
  wire [PATH_LANES-1:0] path_lane_req;
  wire [HSL_GLB_ADDR_W-1:0] path_lane_addr[0:PATH_LANES-1];
  wire [PATH_LANES-1:0] path_lane_gnt;
  wire [PATH_LANES-1:0] path_out_valid;
  wire [PATH_LANES-1:0] path_out_ready;
  wire [3:0] path_out_addr[0:PATH_LANES-1];
  wire [HSL_DATA_W-1:0] path_out_data[0:PATH_LANES-1];
  wire [PATH_LANES-1:0] path_out_write;
  wire [PATH_LANES-1:0] path_out_last;
  wire [TAG_W-1:0] path_out_tag[0:PATH_LANES-1];

  assign path_cmd_ready = |path_lane_ready;
  assign path_lane_valid[0] = path_cmd_valid && path_lane_ready[0];
  assign path_lane_valid[1] = path_cmd_valid && !path_lane_ready[0] && path_lane_ready[1];

  genvar lane;

  generate
    for (lane = 0; lane < PATH_LANES; lane = lane + 1) begin : g_path_lane
      /* verilator lint_off PINCONNECTEMPTY */
      hsl_seq_feed_lane #(
          .TAG_W(TAG_W),
          .STORE(1),
          .AHEAD(1)
      ) u_path_lane (
          .clk(clk),
          .rst_n(rst_n),
          .cmd_valid(path_lane_valid[lane]),
          .cmd_ready(path_lane_ready[lane]),
          .cmd_topo(1'b1),
          .cmd_use_path(path_cmd_item[HSL_ITEM_USE_PATH_BIT]),
          .cmd_path_addr(path_cmd_item[HSL_ITEM_PATH_ADDR_LSB+:HSL_GLB_ADDR_W]),
          .cmd_area_base({HSL_GLB_ADDR_W{1'b0}}),
          .cmd_start({
            {(HSL_QPOS_W - HSL_ITEM_REF_BASE_W) {1'b0}},
            path_cmd_item[HSL_ITEM_REF_BASE_LSB+:HSL_ITEM_REF_BASE_W]
          }),
          .cmd_length(path_cmd_item[HSL_ITEM_P_LEN_LSB+:HSL_ITEM_LEN_W]),
          .cmd_tag({path_cmd_rows, path_cmd_slot}),
          .topo_base(topo_base),
          .topo_clear(topo_clear),
          .glb_req(path_lane_req[lane]),
          .glb_we(),
          .glb_addr(path_lane_addr[lane]),
          .glb_wdata(),
          .glb_gnt(path_lane_gnt[lane]),
          .glb_rvalid(glb_path_rvalid),
          .glb_rdata(glb_path_rdata),
          .out_valid(path_out_valid[lane]),
          .out_ready(path_out_ready[lane]),
          .out_addr(path_out_addr[lane]),
          .out_data(path_out_data[lane]),
          .out_write(path_out_write[lane]),
          .out_last(path_out_last[lane]),
          .out_tag(path_out_tag[lane])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // PATH PORT
  // The lanes take turns on port 5. A lane whose request is shown keeps the
  // port until it is granted, and each lane sees only its own grants.
  reg  path_hold_q;
  reg  path_hold_lane_q;
  reg  path_turn_q;
  wire path_lane;

  assign path_lane = path_hold_q ? path_hold_lane_q :
      (path_lane_req[1] && (!path_lane_req[0] || path_turn_q));
  assign glb_path_req = |path_lane_req;
  assign glb_path_we = 1'b0;
  assign glb_path_addr = path_lane_addr[path_lane];
  assign glb_path_wdata = {HSL_DATA_W{1'b0}};
  assign path_lane_gnt[0] = glb_path_gnt && !path_lane;
  assign path_lane_gnt[1] = glb_path_gnt && path_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_hold_q      <= 1'b0;
      path_hold_lane_q <= 1'b0;
      path_turn_q      <= 1'b0;
    end else begin
      path_hold_q      <= glb_path_req && !glb_path_gnt;
      path_hold_lane_q <= path_lane;
      if (glb_path_req && glb_path_gnt) begin
        path_turn_q <= !path_lane;
      end
    end
  end

  // SEQUENCE BUFFER WRITE PORT
  // The lanes take turns when several have a word. An item is done when its
  // last word is written, in the same cycle as that write.
  localparam integer LANES = PATH_LANES + 1;

  reg     [     LANES-1:0] turn_q;  // one-hot, the lane served first
  reg     [      ROWS-1:0] we_q;
  reg                      sbuf_path_q;
  reg                      sbuf_slot_q;
  reg     [           3:0] sbuf_addr_q;
  reg     [HSL_DATA_W-1:0] sbuf_data_q;
  reg                      query_done_q;
  reg                      path_done_q;
  reg     [      ROWS-1:0] done_rows_q;
  wire    [     LANES-1:0] lane_valid;
  wire    [   2*LANES-1:0] lane_double;
  wire    [   2*LANES-1:0] lane_first;
  wire    [     LANES-1:0] take;
  wire                     take_any;
  wire    [     LANES-1:0] lane_write;
  reg     [     TAG_W-1:0] take_tag;
  reg     [           3:0] take_addr;
  reg     [HSL_DATA_W-1:0] take_data;
  integer                  k;

  assign lane_valid = {path_out_valid, query_out_valid};
  assign lane_write = {path_out_write, query_out_write};
  assign lane_double = {lane_valid, lane_valid};
  assign lane_first = lane_double & ~(lane_double -{{LANES{1'b0}}, turn_q});
  assign take = lane_first[LANES-1:0] | lane_first[2*LANES-1:LANES];
  assign take_any = |lane_valid;
  assign query_out_ready = take[0];
  assign path_out_ready = take[LANES-1:1];

  always @(*) begin
    take_tag  = query_out_tag;
    take_addr = query_out_addr;
    take_data = query_out_data;
    for (k = 0; k < PATH_LANES; k = k + 1) begin
      if (take[k+1]) begin
        take_tag  = path_out_tag[k];
        take_addr = path_out_addr[k];
        take_data = path_out_data[k];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q       <= {{(LANES - 1) {1'b0}}, 1'b1};
      we_q         <= {ROWS{1'b0}};
      sbuf_path_q  <= 1'b0;
      sbuf_slot_q  <= 1'b0;
      sbuf_addr_q  <= 4'd0;
      query_done_q <= 1'b0;
      path_done_q  <= 1'b0;
      done_rows_q  <= {ROWS{1'b0}};
    end else begin
      if (take_any) begin
        turn_q <= {take[LANES-2:0], take[LANES-1]};
      end
      query_done_q <= take[0] && query_out_last;
      path_done_q  <= |(take[LANES-1:1] & path_out_last);
      if (take_any) begin
        we_q        <= |(take & lane_write) ? take_tag[1+:ROWS] : {ROWS{1'b0}};
        sbuf_path_q <= !take[0];
        sbuf_slot_q <= take_tag[0];
        sbuf_addr_q <= take_addr;
        done_rows_q <= take_tag[1+:ROWS];
      end else begin
        we_q <= {ROWS{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (take_any) begin
      sbuf_data_q <= take_data;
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

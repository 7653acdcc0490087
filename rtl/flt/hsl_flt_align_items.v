// Alignment items of the best graph chain, read from the chain and anchor lists.
module hsl_flt_align_items (
    clk,
    rst_n,
    start,
    list_first,
    list_count,
    chain_base,
    topo_base,
    slot,
    parity,
    release_tile,
    done,
    item_count,
    runs_start,
    runs_done,
    penalty_count,
    item_valid,
    item_ready,
    item,
    chain_rd_en,
    chain_rd_addr,
    chain_rd_data,
    list_rd_en,
    list_rd_addr,
    list_rd_data,
    link_rd_en,
    link_rd_addr,
    link_rd_data,
    glb_req,
    glb_addr,
    glb_gnt,
    glb_rvalid,
    vertex_req,
    vertex_addr,
    vertex_gnt,
    vertex_rvalid,
    glb_rdata
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer AW = HSL_ANCHOR_IDX_W;
  localparam integer CW = HSL_ANCHOR_CNT_W;
  localparam integer SW = HSL_ITEM_REF_BASE_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam integer BUF_W = $clog2(HSL_FLT_ALIGN_BUF + 1);

  input wire clk;
  input wire rst_n;

  // TILE
  input wire start;
  input wire [AW-1:0] list_first;
  input wire [CW-1:0] list_count;
  input wire [GA-1:0] chain_base;
  input wire [GA-1:0] topo_base;
  input wire [HSL_SLOT_W-1:0] slot;
  input wire parity;
  input wire release_tile;
  output wire done;
  output reg [HSL_ITEM_ID_W-1:0] item_count;

  // RUN COLLECTION
  output wire runs_start;
  input wire runs_done;
  input wire [HSL_ITEM_ID_W-1:0] penalty_count;

  // ITEMS
  output wire item_valid;
  input wire item_ready;
  output wire [HSL_ITEM_W-1:0] item;

  // LISTS AND LINKS
  output wire chain_rd_en;
  output wire [AW-1:0] chain_rd_addr;
  input wire [AW-1:0] chain_rd_data;
  output wire list_rd_en;
  output wire [AW-1:0] list_rd_addr;
  input wire [AW-1:0] list_rd_data;
  output wire link_rd_en;
  output wire [AW-1:0] link_rd_addr;
  // The predecessor fields serve the list walk only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_FLT_LINK_W-1:0] link_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // BUFFER CLIENTS (chain words, vertex words)
  output wire glb_req;
  output wire [GA-1:0] glb_addr;
  input wire glb_gnt;
  input wire glb_rvalid;
  output wire vertex_req;
  output wire [GA-1:0] vertex_addr;
  input wire vertex_gnt;
  input wire vertex_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [CW-1:0] CW_ONE = 1;
  localparam [AW-1:0] AW_ONE = 1;
  localparam [BUF_W-1:0] BUF_ROOM = HSL_FLT_ALIGN_BUF[BUF_W-1:0];

  // STATES
  localparam [1:0] IW_IDLE = 2'd0;
  localparam [1:0] IW_RUN = 2'd1;
  localparam [1:0] IW_FINISH = 2'd2;

  reg  [             1:0] state_q;

  // CHAINS READ AHEAD
  wire                    chains_busy;
  wire                    head_valid;
  wire                    head_last;
  wire [          AW-1:0] head_end;
  wire [          CW-1:0] head_count;
  wire [  HSL_QPOS_W-1:0] head_q_start;
  wire [HSL_OFFSET_W-1:0] head_r_start;
  wire [          GA-1:0] head_bridge_addr;
  wire [  HSL_DIST_W-1:0] head_bridge_dist;
  wire [          SW-1:0] head_seq_base;
  wire                    head_pop;

  hsl_flt_align_chains u_chains (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start && !release_tile),
      .stop            (release_tile),
      .topo_base       (topo_base),
      .chain_base      (chain_base),
      .list_first      (list_first),
      .list_count      (list_count),
      .runs_start      (runs_start),
      .busy            (chains_busy),
      .head_valid      (head_valid),
      .head_last       (head_last),
      .head_end        (head_end),
      .head_count      (head_count),
      .head_q_start    (head_q_start),
      .head_r_start    (head_r_start),
      .head_bridge_addr(head_bridge_addr),
      .head_bridge_dist(head_bridge_dist),
      .head_seq_base   (head_seq_base),
      .pop             (head_pop),
      .list_rd_en      (chain_rd_en),
      .list_rd_addr    (chain_rd_addr),
      .list_rd_data    (chain_rd_data),
      .chain_req       (glb_req),
      .chain_addr      (glb_addr),
      .chain_gnt       (glb_gnt),
      .chain_rvalid    (glb_rvalid),
      .vertex_req      (vertex_req),
      .vertex_addr     (vertex_addr),
      .vertex_gnt      (vertex_gnt),
      .vertex_rvalid   (vertex_rvalid),
      .glb_rdata       (glb_rdata)
  );

  // CURRENT CHAIN
  reg                     cur_valid_q;
  reg                     cur_last_q;
  reg  [          AW-1:0] pos_q;  // anchor list position of the next anchor
  reg  [          CW-1:0] left_q;  // anchors not yet entered
  reg                     first_q;
  reg  [  HSL_QPOS_W-1:0] cur_q_start_q;
  reg  [HSL_OFFSET_W-1:0] cur_r_start_q;
  reg  [          SW-1:0] cur_seq_base_q;

  // TOKEN PIPELINE
  // Stage 1 reads the link at the list's output, stage 2 has the link's
  // ends, stage 3 forms the differences and stage 4 saturates. A token enters
  // only while the buffer has room for it and for every token ahead of it.
  // Field a is the chain's q_start for an anchor and the next chain's q_start
  // for a bridge, field b its r_start or the bridge address.
  reg                     p1_valid_q;
  reg                     p2_valid_q;
  reg                     p3_valid_q;
  reg                     p4_valid_q;
  reg                     p1_bridge_q;
  reg                     p2_bridge_q;
  reg                     p3_bridge_q;
  reg                     p4_bridge_q;
  reg                     p1_first_q;
  reg                     p2_first_q;
  reg                     p3_first_q;
  reg                     p1_last_q;
  reg                     p2_last_q;
  reg                     p3_last_q;
  reg                     p4_last_q;
  reg  [          SW-1:0] p1_seq_q;
  reg  [          SW-1:0] p2_seq_q;
  reg  [          SW-1:0] p3_seq_q;
  reg  [  HSL_QPOS_W-1:0] p1_a_q;
  reg  [  HSL_QPOS_W-1:0] p2_a_q;
  reg  [  HSL_QPOS_W-1:0] p3_a_q;
  reg  [          GA-1:0] p1_b_q;
  reg  [          GA-1:0] p2_b_q;
  reg  [          GA-1:0] p3_b_q;
  reg  [  HSL_DIST_W-1:0] p1_c_q;
  reg  [  HSL_DIST_W-1:0] p2_c_q;
  reg  [  HSL_DIST_W-1:0] p3_c_q;
  reg  [  HSL_QPOS_W-1:0] p3_q_end_q;
  reg  [HSL_OFFSET_W-1:0] p3_r_end_q;
  reg  [  HSL_QPOS_W-1:0] prev_q_end_q;
  reg  [HSL_OFFSET_W-1:0] prev_r_end_q;
  reg  [  HSL_QPOS_W-1:0] p4_q_start_q;
  reg  [  HSL_QPOS_W-1:0] p4_q_len_q;
  reg  [  HSL_DIST_W-1:0] p4_p_len_q;
  reg  [          GA-1:0] p4_path_addr_q;
  reg  [          SW-1:0] p4_ref_base_q;

  wire [       BUF_W-1:0] out_count;
  wire [       BUF_W-1:0] pipe_items;
  // The buffer always has room for an item that leaves stage 4.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    out_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    room;
  wire                    can_enter;
  wire                    anchor_go;
  wire                    enter_anchor;
  wire                    enter_switch;
  wire                    enter_bridge;

  assign pipe_items = out_count + {{(BUF_W - 1) {1'b0}}, p1_valid_q} +
      {{(BUF_W - 1) {1'b0}}, p2_valid_q} + {{(BUF_W - 1) {1'b0}}, p3_valid_q} +
      {{(BUF_W - 1) {1'b0}}, p4_valid_q};
  assign room = (pipe_items < BUF_ROOM);
  assign can_enter = (state_q == IW_RUN) && room && !release_tile;
  assign anchor_go = cur_valid_q && (left_q != {CW{1'b0}});

  // After a chain's last anchor the bridge to the next chain enters, and
  // the next chain is taken from the queue in the same cycle.
  assign enter_anchor = can_enter && anchor_go;
  assign enter_switch = can_enter && !anchor_go && head_valid && (!cur_valid_q || !cur_last_q);
  assign enter_bridge = enter_switch && cur_valid_q;
  assign head_pop = enter_switch;

  assign list_rd_en = enter_anchor;
  assign list_rd_addr = pos_q;
  assign link_rd_en = p1_valid_q && !p1_bridge_q;
  assign link_rd_addr = list_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= enter_anchor || enter_bridge;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  always @(posedge clk) begin
    p1_bridge_q <= enter_bridge;
    p1_first_q  <= first_q;
    p1_last_q   <= enter_anchor && cur_last_q && (left_q == CW_ONE);
    p1_seq_q    <= cur_seq_base_q;
    p1_a_q      <= enter_bridge ? head_q_start : cur_q_start_q;
    p1_b_q      <= enter_bridge ? head_bridge_addr : cur_r_start_q;
    p1_c_q      <= head_bridge_dist;

    p2_bridge_q <= p1_bridge_q;
    p2_first_q  <= p1_first_q;
    p2_last_q   <= p1_last_q;
    p2_seq_q    <= p1_seq_q;
    p2_a_q      <= p1_a_q;
    p2_b_q      <= p1_b_q;
    p2_c_q      <= p1_c_q;

    p3_bridge_q <= p2_bridge_q;
    p3_first_q  <= p2_first_q;
    p3_last_q   <= p2_last_q;
    p3_seq_q    <= p2_seq_q;
    p3_a_q      <= p2_a_q;
    p3_b_q      <= p2_b_q;
    p3_c_q      <= p2_c_q;
    p3_q_end_q  <= link_rd_data[HSL_FLT_LINK_Q_END_LSB+:HSL_QPOS_W];
    p3_r_end_q  <= link_rd_data[HSL_FLT_LINK_R_END_LSB+:HSL_OFFSET_W];
  end

  // DIFFERENCES
  // A bridge starts at the q_end of the anchor before it, which is its
  // chain's q_end.
  wire [  HSL_QPOS_W-1:0] from_q;
  wire [HSL_OFFSET_W-1:0] from_r;

  assign from_q = p3_first_q ? p3_a_q : prev_q_end_q;
  assign from_r = p3_first_q ? p3_b_q : prev_r_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q_end_q <= {HSL_QPOS_W{1'b0}};
      prev_r_end_q <= {HSL_OFFSET_W{1'b0}};
    end else if (p3_valid_q && !p3_bridge_q) begin
      prev_q_end_q <= p3_q_end_q;
      prev_r_end_q <= p3_r_end_q;
    end
  end

  always @(posedge clk) begin
    p4_bridge_q <= p3_bridge_q;
    p4_last_q   <= p3_last_q;
    if (p3_bridge_q) begin
      p4_q_start_q   <= prev_q_end_q;
      p4_q_len_q     <= p3_a_q - prev_q_end_q;
      p4_p_len_q     <= p3_c_q;
      p4_path_addr_q <= p3_b_q;
      p4_ref_base_q  <= {SW{1'b0}};
    end else begin
      p4_q_start_q   <= from_q;
      p4_q_len_q     <= p3_q_end_q - from_q;
      p4_p_len_q     <= {{(HSL_DIST_W - HSL_OFFSET_W) {1'b0}}, p3_r_end_q - from_r};
      p4_path_addr_q <= {GA{1'b0}};
      p4_ref_base_q  <= p3_seq_q + {{(SW - HSL_OFFSET_W) {1'b0}}, from_r};
    end
  end

  // ITEM BUFFER
  // A bridge with nothing on either side is left out before it takes an ID.
  wire [     LEN_W-1:0] q_len_sat;
  wire                  p4_empty;
  wire                  item_push;
  wire [HSL_ITEM_W-1:0] offer;

  assign q_len_sat = (p4_q_len_q > {{(HSL_QPOS_W - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
      p4_q_len_q[LEN_W-1:0];
  assign p4_empty = p4_bridge_q && (p4_q_len_q == {HSL_QPOS_W{1'b0}}) &&
      (p4_p_len_q == {HSL_DIST_W{1'b0}});
  assign item_push = p4_valid_q && !p4_empty;

  assign offer[HSL_ITEM_ID_LSB+:HSL_ITEM_ID_W] = item_count;
  assign offer[HSL_ITEM_EDIT_BIT] = 1'b0;
  assign offer[HSL_ITEM_Q_START_LSB+:HSL_QPOS_W] = p4_q_start_q;
  assign offer[HSL_ITEM_Q_LEN_LSB+:LEN_W] = q_len_sat;
  assign offer[HSL_ITEM_P_LEN_LSB+:LEN_W] = p4_p_len_q;
  assign offer[HSL_ITEM_PATH_ADDR_LSB+:GA] = p4_path_addr_q;
  assign offer[HSL_ITEM_USE_PATH_BIT] = p4_bridge_q;
  assign offer[HSL_ITEM_REF_BASE_LSB+:HSL_ITEM_REF_BASE_W] = p4_ref_base_q;
  assign offer[HSL_ITEM_FIRST_ROW_LSB+:HSL_ITEM_FIRST_ROW_W] = {HSL_ITEM_FIRST_ROW_W{1'b0}};
  assign offer[HSL_ITEM_ROWS_LSB+:HSL_ITEM_ROWS_W] = {HSL_ITEM_ROWS_W{1'b0}};
  assign offer[HSL_ITEM_RANK_LSB+:HSL_ITEM_RANK_W] = {HSL_ITEM_RANK_W{1'b0}};
  assign offer[HSL_ITEM_PAIR_LSB+:HSL_ITEM_PAIR_W] = {HSL_ITEM_PAIR_W{1'b0}};
  assign offer[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W] = slot;
  assign offer[HSL_ITEM_PARITY_BIT] = parity;
  assign offer[HSL_ITEM_LAST_BIT] = p4_last_q;

  hsl_fifo #(
      .WIDTH(HSL_ITEM_W),
      .DEPTH(HSL_FLT_ALIGN_BUF)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_push),
      .in_ready (out_ready),
      .in_data  (offer),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item),
      .count    (out_count)
  );

  // CONTROL
  // A released tile enters no further token. The tokens in the pipeline and
  // the items in the buffer still go out, so the handshake with the
  // scheduler is never broken, and the words of reads still in flight are
  // dropped before ALIGN is answered.
  reg  runs_done_seen_q;
  reg  done_q;
  wire pipe_empty;

  assign pipe_empty = !p1_valid_q && !p2_valid_q && !p3_valid_q && !p4_valid_q && !item_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= IW_IDLE;
      done_q         <= 1'b0;
      item_count     <= {HSL_ITEM_ID_W{1'b0}};
      cur_valid_q    <= 1'b0;
      cur_last_q     <= 1'b0;
      pos_q          <= {AW{1'b0}};
      left_q         <= {CW{1'b0}};
      first_q        <= 1'b0;
      cur_q_start_q  <= {HSL_QPOS_W{1'b0}};
      cur_r_start_q  <= {HSL_OFFSET_W{1'b0}};
      cur_seq_base_q <= {SW{1'b0}};
    end else begin
      done_q <= 1'b0;

      if (item_push) begin
        item_count <= item_count + 1'b1;
      end

      if (enter_anchor) begin
        pos_q   <= pos_q + AW_ONE;
        left_q  <= left_q - CW_ONE;
        first_q <= 1'b0;
      end
      if (enter_switch) begin
        cur_valid_q    <= 1'b1;
        cur_last_q     <= head_last;
        pos_q          <= head_end - head_count[AW-1:0] + AW_ONE;
        left_q         <= head_count;
        first_q        <= 1'b1;
        cur_q_start_q  <= head_q_start;
        cur_r_start_q  <= head_r_start;
        cur_seq_base_q <= head_seq_base;
      end

      case (state_q)
        IW_IDLE: begin
          if (start) begin
            item_count  <= {HSL_ITEM_ID_W{1'b0}};
            cur_valid_q <= 1'b0;
            state_q     <= release_tile ? IW_FINISH : IW_RUN;
          end
        end
        IW_RUN: begin
          if (release_tile || (cur_valid_q && cur_last_q && !anchor_go)) begin
            state_q <= IW_FINISH;
          end
        end
        default: begin
          if (pipe_empty && !chains_busy &&
              (release_tile || (runs_done_seen_q && (penalty_count == item_count)))) begin
            done_q  <= 1'b1;
            state_q <= IW_IDLE;
          end
        end
      endcase
    end
  end

  // The run collector may finish before the last penalty arrives.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_done_seen_q <= 1'b0;
    end else if (start) begin
      runs_done_seen_q <= 1'b0;
    end else if (runs_done) begin
      runs_done_seen_q <= 1'b1;
    end
  end

  assign done = done_q;

endmodule

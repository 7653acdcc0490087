// Best graph chain walk, second-best score, record path and alignment items.
module hsl_flt_align (
    input wire clk,
    input wire rst_n,

    // TILE
    input  wire        start,
    input  wire [12:0] chain_count,
    input  wire [23:0] best_score,
    input  wire [11:0] best_index,
    input  wire [15:0] link_base,
    input  wire [15:0] chain_base,
    input  wire [15:0] region_top,
    input  wire [15:0] topo_base,
    input  wire [ 1:0] slot,
    input  wire        parity,
    output wire        done,

    // RECORD FIELDS
    output reg        unmapped,
    output reg        no_second,
    output reg [23:0] second_score,
    output reg [ 7:0] mapq,
    output reg [31:0] query_start,
    output reg [31:0] query_end,
    output reg [15:0] ref_start,
    output reg [15:0] ref_end,
    output reg [31:0] path_count,
    output reg [15:0] best_chains,
    output reg [15:0] item_count,
    output reg [15:0] area_base,
    output reg        path_overflow,

    // RUN COLLECTION
    output reg          runs_start,
    output reg  [ 15:0] runs_addr,
    output reg  [255:0] runs_word,
    output reg  [  2:0] runs_fill,
    input  wire         runs_done,
    input  wire [ 15:0] penalty_count,

    // ITEMS
    output wire         item_valid,
    input  wire         item_ready,
    output wire [143:0] item,

    // BUFFER CLIENT
    output wire         glb_req,
    output wire         glb_we,
    output wire [ 15:0] glb_addr,
    output wire [255:0] glb_wdata,
    input  wire         glb_gnt,
    input  wire         glb_rvalid,
    input  wire [255:0] glb_rdata
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};

  // STATES
  localparam [4:0] AL_IDLE = 5'd0;
  localparam [4:0] AL_BACK = 5'd1;
  localparam [4:0] AL_BACK_WAIT = 5'd2;
  localparam [4:0] AL_BACK_WRITE = 5'd3;
  localparam [4:0] AL_SCAN = 5'd4;
  localparam [4:0] AL_SCAN_WAIT = 5'd5;
  localparam [4:0] AL_MAPQ = 5'd6;
  localparam [4:0] AL_MAPQ_WAIT = 5'd7;
  localparam [4:0] AL_PATH = 5'd8;
  localparam [4:0] AL_PATH_WAIT = 5'd9;
  localparam [4:0] AL_BRIDGE = 5'd10;
  localparam [4:0] AL_BRIDGE_WAIT = 5'd11;
  localparam [4:0] AL_ENTRY = 5'd12;
  localparam [4:0] AL_ENTRY_WAIT = 5'd13;
  localparam [4:0] AL_PUSH = 5'd14;
  localparam [4:0] AL_PACK_WRITE = 5'd15;
  localparam [4:0] AL_HEADER = 5'd16;
  localparam [4:0] AL_HEADER_WAIT = 5'd17;
  localparam [4:0] AL_CHAIN = 5'd18;
  localparam [4:0] AL_CHAIN_WAIT = 5'd19;
  localparam [4:0] AL_VERTEX = 5'd20;
  localparam [4:0] AL_VERTEX_WAIT = 5'd21;
  localparam [4:0] AL_REVERSE = 5'd22;
  localparam [4:0] AL_REVERSE_WAIT = 5'd23;
  localparam [4:0] AL_REVERSE_WRITE = 5'd24;
  localparam [4:0] AL_FORWARD = 5'd25;
  localparam [4:0] AL_FORWARD_WAIT = 5'd26;
  localparam [4:0] AL_ITEM = 5'd27;
  localparam [4:0] AL_BRIDGE_ITEM = 5'd28;
  localparam [4:0] AL_FINISH = 5'd29;
  localparam [4:0] AL_NEXT = 5'd30;
  localparam [4:0] AL_NEXT_WAIT = 5'd31;

  reg  [            4:0] state_q;
  reg  [            4:0] return_q;
  reg                    done_q;
  reg  [           11:0] cur_q;
  reg  [           11:0] first_q;
  reg                    next_valid_q;
  reg  [            2:0] next_q;
  reg  [           12:0] scan_q;
  reg  [ HSL_DATA_W-1:0] word_q;
  reg  [ HSL_DATA_W-1:0] next_word_q;
  reg                    second_valid_q;
  reg  [HSL_SCORE_W-1:0] second_work_q;
  reg                    mapq_start_q;

  // chain words in use
  wire                   word_pred_valid;
  wire [            2:0] word_pred;
  wire                   word_next_valid;
  wire [            2:0] word_next;
  wire [           11:0] word_next_index;

  assign word_pred_valid = word_q[HSL_FLT_CW_GPRED_VALID_BIT];
  assign word_pred = word_q[HSL_FLT_CW_GPRED_LSB+:3];
  assign word_next_valid = word_q[HSL_FLT_CW_NEXT_VALID_BIT];
  assign word_next = word_q[HSL_FLT_CW_NEXT_LSB+:3];
  assign word_next_index = cur_q + 12'd1 + {9'd0, word_next};

  // PACKER
  reg  [HSL_DATA_W-1:0] pack_q;
  reg  [           3:0] pack_fill_q;
  reg  [        GA-1:0] pack_addr_q;
  reg                   push;
  reg  [          15:0] push_vertex;
  wire [HSL_DATA_W-1:0] pack_next;

  genvar e;
  generate
    for (e = 0; e < HSL_FLT_ENTRIES_PER_WORD; e = e + 1) begin : g_pack
      assign pack_next[e*32+:32] = (pack_fill_q[2:0] == e) ? {16'd0, push_vertex} :
          pack_q[e*32+:32];
    end
  endgenerate

  // BRIDGE ENTRIES
  reg  [        GA-1:0] bridge_addr_q;
  reg  [           8:0] bridge_vertices_q;
  reg  [           8:0] entry_q;
  reg  [HSL_DATA_W-1:0] entry_word_q;
  wire [          15:0] entry_vertex;

  assign entry_vertex = entry_word_q[entry_q[1:0]*HSL_PENT_W+HSL_PENT_VERTEX_LSB+:16];

  // ANCHOR WALK
  reg  [            GA-1:0] vertex_table_q;
  reg  [              23:0] seq_base_q;
  reg  [              11:0] anchor_q;
  reg                       anchor_next_valid_q;
  reg  [              11:0] anchor_next_q;
  reg  [    HSL_QPOS_W-1:0] prev_q_end_q;
  reg  [  HSL_OFFSET_W-1:0] prev_r_end_q;
  reg  [    HSL_QPOS_W-1:0] link_q_end_q;
  reg  [  HSL_OFFSET_W-1:0] link_r_end_q;
  reg                       link_next_valid_q;
  reg  [              11:0] link_next_q;

  wire [HSL_FLT_LINK_W-1:0] link_entry;
  wire [HSL_FLT_LINK_W-1:0] link_reversed;
  wire [    HSL_DATA_W-1:0] link_word_reversed;

  assign link_entry = word_q[anchor_q[1:0]*HSL_FLT_LINK_W+:HSL_FLT_LINK_W];
  assign link_reversed = {
    link_entry[HSL_FLT_LINK_W-1:HSL_FLT_LINK_R_END_LSB], 3'd0, anchor_next_q, anchor_next_valid_q
  };

  generate
    for (e = 0; e < HSL_FLT_LINKS_PER_WORD; e = e + 1) begin : g_link
      assign link_word_reversed[e*HSL_FLT_LINK_W+:HSL_FLT_LINK_W] = (anchor_q[1:0] == e) ?
          link_reversed : word_q[e*HSL_FLT_LINK_W+:HSL_FLT_LINK_W];
    end
  endgenerate

  // CURRENT CHAIN
  wire [  HSL_QPOS_W-1:0] chain_q_start;
  wire [  HSL_QPOS_W-1:0] chain_q_end;
  wire [HSL_OFFSET_W-1:0] chain_r_start;
  wire [HSL_VERTEX_W-1:0] chain_vertex;
  wire [            11:0] chain_end_anchor;
  wire [  HSL_QPOS_W-1:0] next_q_start;
  wire [  HSL_QPOS_W-1:0] bridge_gap;
  wire [          GA-1:0] next_bridge_addr;
  wire [  HSL_DIST_W-1:0] next_bridge_dist;

  assign chain_q_start = word_q[HSL_CHAIN_Q_START_LSB+:HSL_QPOS_W];
  assign chain_q_end = word_q[HSL_CHAIN_Q_END_LSB+:HSL_QPOS_W];
  assign chain_r_start = word_q[HSL_CHAIN_R_START_LSB+:HSL_OFFSET_W];
  assign chain_vertex = word_q[HSL_CHAIN_VERTEX_LSB+:HSL_VERTEX_W];
  assign chain_end_anchor = word_q[HSL_CHAIN_END_ANCHOR_LSB+:12];
  assign next_q_start = next_word_q[HSL_CHAIN_Q_START_LSB+:HSL_QPOS_W];
  assign bridge_gap = next_q_start - chain_q_end;
  assign next_bridge_addr = next_word_q[HSL_FLT_CW_BRIDGE_ADDR_LSB+:GA];
  assign next_bridge_dist = next_word_q[HSL_FLT_CW_BRIDGE_DIST_LSB+:HSL_DIST_W];

  // MAPPING QUALITY
  wire                  mapq_valid;
  wire [HSL_MAPQ_W-1:0] mapq_value;

  hsl_flt_mapq u_mapq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mapq_start_q),
      .best     (best_score),
      .second   (second_score),
      .out_valid(mapq_valid),
      .mapq     (mapq_value)
  );

  // ITEM FIELDS
  reg  [HSL_QPOS_W-1:0] item_q_start;
  reg  [HSL_QPOS_W-1:0] item_q_len;
  reg  [HSL_DIST_W-1:0] item_p_len;
  reg                   item_use_path;
  reg  [          23:0] item_ref_base;
  reg                   item_last;
  wire [     LEN_W-1:0] item_q_sat;
  wire [     LEN_W-1:0] item_p_sat;

  always @(*) begin
    if (state_q == AL_BRIDGE_ITEM) begin
      item_q_start  = chain_q_end;
      item_q_len    = bridge_gap;
      item_p_len    = next_bridge_dist;
      item_use_path = 1'b1;
      item_ref_base = 24'd0;
      item_last     = 1'b0;
    end else begin
      item_q_start  = prev_q_end_q;
      item_q_len    = link_q_end_q - prev_q_end_q;
      item_p_len    = {{(HSL_DIST_W - HSL_OFFSET_W) {1'b0}}, link_r_end_q - prev_r_end_q};
      item_use_path = 1'b0;
      item_ref_base = seq_base_q + {8'd0, prev_r_end_q};
      item_last     = !link_next_valid_q && !word_next_valid;
    end
  end

  assign item_q_sat = (item_q_len > {{(HSL_QPOS_W - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
      item_q_len[LEN_W-1:0];
  assign item_p_sat = (item_p_len > {{(HSL_DIST_W - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
      item_p_len[LEN_W-1:0];

  assign item[HSL_ITEM_ID_LSB+:16] = item_count;
  assign item[HSL_ITEM_EDIT_BIT] = 1'b0;
  assign item[HSL_ITEM_Q_START_LSB+:HSL_QPOS_W] = item_q_start;
  assign item[HSL_ITEM_Q_LEN_LSB+:LEN_W] = item_q_sat;
  assign item[HSL_ITEM_P_LEN_LSB+:LEN_W] = item_p_sat;
  assign item[HSL_ITEM_PATH_ADDR_LSB+:GA] = next_bridge_addr;
  assign item[HSL_ITEM_USE_PATH_BIT] = item_use_path;
  assign item[HSL_ITEM_REF_BASE_LSB+:24] = item_ref_base;
  assign item[HSL_ITEM_FIRST_ROW_LSB+:4] = 4'd0;
  assign item[HSL_ITEM_ROWS_LSB+:5] = 5'd0;
  assign item[HSL_ITEM_RANK_LSB+:5] = 5'd0;
  assign item[HSL_ITEM_PAIR_LSB+:12] = 12'd0;
  assign item[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W] = slot;
  assign item[HSL_ITEM_PARITY_BIT] = parity;
  assign item[HSL_ITEM_LAST_BIT] = item_last;
  assign item_valid = (state_q == AL_ITEM) ||
      ((state_q == AL_BRIDGE_ITEM) && ((bridge_gap != 0) || (next_bridge_dist != 0)));

  // PUSH SOURCES
  always @(*) begin
    push        = 1'b0;
    push_vertex = 16'd0;
    if ((state_q == AL_PATH_WAIT) && glb_rvalid) begin
      push        = 1'b1;
      push_vertex = glb_rdata[HSL_CHAIN_VERTEX_LSB+:HSL_VERTEX_W];
    end else if (state_q == AL_PUSH) begin
      push        = 1'b1;
      push_vertex = entry_vertex;
    end
  end

  // The run collector may finish before the last penalty arrives.
  reg runs_done_seen;
  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= AL_IDLE;
      return_q            <= AL_IDLE;
      done_q              <= 1'b0;
      cur_q               <= 12'd0;
      first_q             <= 12'd0;
      next_valid_q        <= 1'b0;
      next_q              <= 3'd0;
      scan_q              <= 13'd0;
      word_q              <= {HSL_DATA_W{1'b0}};
      next_word_q         <= {HSL_DATA_W{1'b0}};
      second_valid_q      <= 1'b0;
      second_work_q       <= {HSL_SCORE_W{1'b0}};
      mapq_start_q        <= 1'b0;
      pack_q              <= {HSL_DATA_W{1'b0}};
      pack_fill_q         <= 4'd0;
      pack_addr_q         <= {GA{1'b0}};
      bridge_addr_q       <= {GA{1'b0}};
      bridge_vertices_q   <= 9'd0;
      entry_q             <= 9'd0;
      entry_word_q        <= {HSL_DATA_W{1'b0}};
      vertex_table_q      <= {GA{1'b0}};
      seq_base_q          <= 24'd0;
      anchor_q            <= 12'd0;
      anchor_next_valid_q <= 1'b0;
      anchor_next_q       <= 12'd0;
      prev_q_end_q        <= {HSL_QPOS_W{1'b0}};
      prev_r_end_q        <= {HSL_OFFSET_W{1'b0}};
      link_q_end_q        <= {HSL_QPOS_W{1'b0}};
      link_r_end_q        <= {HSL_OFFSET_W{1'b0}};
      link_next_valid_q   <= 1'b0;
      link_next_q         <= 12'd0;
      unmapped            <= 1'b0;
      no_second           <= 1'b0;
      second_score        <= {HSL_SCORE_W{1'b0}};
      mapq                <= {HSL_MAPQ_W{1'b0}};
      query_start         <= {HSL_QPOS_W{1'b0}};
      query_end           <= {HSL_QPOS_W{1'b0}};
      ref_start           <= {HSL_OFFSET_W{1'b0}};
      ref_end             <= {HSL_OFFSET_W{1'b0}};
      path_count          <= 32'd0;
      best_chains         <= 16'd0;
      item_count          <= 16'd0;
      area_base           <= {GA{1'b0}};
      path_overflow       <= 1'b0;
      runs_start          <= 1'b0;
      runs_addr           <= {GA{1'b0}};
      runs_word           <= {HSL_DATA_W{1'b0}};
      runs_fill           <= 3'd0;
    end else begin
      done_q       <= 1'b0;
      mapq_start_q <= 1'b0;
      runs_start   <= 1'b0;

      // packer
      if (push) begin
        pack_q      <= pack_next;
        pack_fill_q <= pack_fill_q + 4'd1;
        path_count  <= path_count + 32'd1;
      end

      case (state_q)
        AL_IDLE: begin
          if (start) begin
            unmapped       <= (chain_count == 13'd0);
            no_second      <= 1'b0;
            second_score   <= {HSL_SCORE_W{1'b0}};
            mapq           <= {HSL_MAPQ_W{1'b0}};
            query_start    <= {HSL_QPOS_W{1'b0}};
            query_end      <= {HSL_QPOS_W{1'b0}};
            ref_start      <= {HSL_OFFSET_W{1'b0}};
            ref_end        <= {HSL_OFFSET_W{1'b0}};
            path_count     <= 32'd0;
            best_chains    <= 16'd0;
            item_count     <= 16'd0;
            path_overflow  <= 1'b0;
            area_base      <= chain_base + {3'd0, chain_count};
            pack_addr_q    <= chain_base + {3'd0, chain_count} + 16'd2;
            pack_q         <= {HSL_DATA_W{1'b0}};
            pack_fill_q    <= 4'd0;
            cur_q          <= best_index;
            next_valid_q   <= 1'b0;
            next_q         <= 3'd0;
            second_valid_q <= 1'b0;
            second_work_q  <= {HSL_SCORE_W{1'b0}};
            if (chain_count == 13'd0) begin
              area_base <= link_base;
              done_q    <= 1'b1;
            end else begin
              state_q <= AL_BACK;
            end
          end
        end

        // BACK POINTERS OF THE BEST CHAIN
        AL_BACK: begin
          if (glb_gnt) begin
            state_q <= AL_BACK_WAIT;
          end
        end
        AL_BACK_WAIT: begin
          if (glb_rvalid) begin
            word_q <= glb_rdata;
            if (best_chains == 16'd0) begin
              query_end <= glb_rdata[HSL_CHAIN_Q_END_LSB+:HSL_QPOS_W];
              ref_end   <= glb_rdata[HSL_CHAIN_R_END_LSB+:HSL_OFFSET_W];
            end
            state_q <= AL_BACK_WRITE;
          end
        end
        AL_BACK_WRITE: begin
          if (glb_gnt) begin
            best_chains  <= best_chains + 16'd1;
            next_valid_q <= 1'b1;
            next_q       <= word_pred;
            if (word_pred_valid) begin
              cur_q   <= cur_q - 12'd1 - {9'd0, word_pred};
              state_q <= AL_BACK;
            end else begin
              first_q     <= cur_q;
              query_start <= chain_q_start;
              ref_start   <= chain_r_start;
              scan_q      <= 13'd0;
              state_q     <= AL_SCAN;
            end
          end
        end

        // SECOND-BEST SCORE
        AL_SCAN: begin
          if (scan_q == chain_count) begin
            no_second    <= !second_valid_q;
            second_score <= second_work_q;
            state_q      <= AL_MAPQ;
          end else if (glb_gnt) begin
            state_q <= AL_SCAN_WAIT;
          end
        end
        AL_SCAN_WAIT: begin
          if (glb_rvalid) begin
            if (!glb_rdata[HSL_FLT_CW_ON_BEST_BIT] && (!second_valid_q || ($signed(
                    glb_rdata[HSL_FLT_CW_G_LSB+:HSL_SCORE_W]
                ) > $signed(
                    second_work_q
                )))) begin
              second_valid_q <= 1'b1;
              second_work_q  <= glb_rdata[HSL_FLT_CW_G_LSB+:HSL_SCORE_W];
            end
            scan_q  <= scan_q + 13'd1;
            state_q <= AL_SCAN;
          end
        end
        AL_MAPQ: begin
          mapq_start_q <= 1'b1;
          state_q      <= AL_MAPQ_WAIT;
        end
        AL_MAPQ_WAIT: begin
          if (mapq_valid) begin
            mapq    <= mapq_value;
            cur_q   <= first_q;
            state_q <= AL_PATH;
          end
        end

        // RECORD PATH
        AL_PATH: begin
          if (glb_gnt) begin
            state_q <= AL_PATH_WAIT;
          end
        end
        AL_PATH_WAIT: begin
          if (glb_rvalid) begin
            word_q <= glb_rdata;
            if (glb_rdata[HSL_FLT_CW_NEXT_VALID_BIT]) begin
              cur_q <= cur_q + 12'd1 + {9'd0, glb_rdata[HSL_FLT_CW_NEXT_LSB+:3]};
              return_q <= AL_BRIDGE;
            end else begin
              return_q <= AL_HEADER;
            end
            state_q <= (pack_fill_q == 4'd7) ? AL_PACK_WRITE :
                (glb_rdata[HSL_FLT_CW_NEXT_VALID_BIT] ? AL_BRIDGE : AL_HEADER);
          end
        end
        AL_BRIDGE: begin
          // first the next chain word for its bridge, then the bridge record
          if (glb_gnt) begin
            state_q <= AL_BRIDGE_WAIT;
          end
        end
        AL_BRIDGE_WAIT: begin
          if (glb_rvalid) begin
            if (entry_q == 9'd0) begin
              bridge_addr_q <= glb_rdata[HSL_FLT_CW_BRIDGE_ADDR_LSB+:GA];
              entry_q       <= 9'd1;
              state_q       <= AL_BRIDGE;
            end else begin
              bridge_vertices_q <= glb_rdata[HSL_PREC_VERTICES_LSB+:9];
              if (glb_rdata[HSL_PREC_VERTICES_LSB+:9] > 9'd2) begin
                state_q <= AL_ENTRY;
              end else begin
                entry_q <= 9'd0;
                state_q <= AL_PATH;
              end
            end
          end
        end
        AL_ENTRY: begin
          if (glb_gnt) begin
            state_q <= AL_ENTRY_WAIT;
          end
        end
        AL_ENTRY_WAIT: begin
          if (glb_rvalid) begin
            entry_word_q <= glb_rdata;
            state_q      <= AL_PUSH;
          end
        end
        AL_PUSH: begin
          entry_q <= entry_q + 9'd1;
          if (entry_q + 9'd2 == bridge_vertices_q) begin
            return_q <= AL_PATH;
          end else if (entry_q[1:0] == 2'd3) begin
            return_q <= AL_ENTRY;
          end else begin
            return_q <= AL_PUSH;
          end
          if (entry_q + 9'd2 == bridge_vertices_q) begin
            state_q <= (pack_fill_q == 4'd7) ? AL_PACK_WRITE : AL_PATH;
          end else if (entry_q[1:0] == 2'd3) begin
            state_q <= (pack_fill_q == 4'd7) ? AL_PACK_WRITE : AL_ENTRY;
          end else begin
            state_q <= (pack_fill_q == 4'd7) ? AL_PACK_WRITE : AL_PUSH;
          end
          if (entry_q + 9'd2 == bridge_vertices_q) begin
            entry_q <= 9'd0;
          end
        end
        AL_PACK_WRITE: begin
          if (glb_gnt || (pack_addr_q >= region_top)) begin
            path_overflow <= path_overflow || (pack_addr_q >= region_top);
            pack_addr_q   <= pack_addr_q + 16'd1;
            pack_q        <= {HSL_DATA_W{1'b0}};
            pack_fill_q   <= 4'd0;
            state_q       <= return_q;
          end
        end

        // ITEMS
        AL_HEADER: begin
          if (glb_gnt) begin
            state_q <= AL_HEADER_WAIT;
          end
        end
        AL_HEADER_WAIT: begin
          if (glb_rvalid) begin
            vertex_table_q <= topo_base + glb_rdata[HSL_BH_VERTEX_OFF_LSB+5+:GA];
            runs_start     <= 1'b1;
            runs_addr      <= pack_addr_q;
            runs_word      <= pack_q;
            runs_fill      <= pack_fill_q[2:0];
            cur_q          <= first_q;
            state_q        <= AL_CHAIN;
          end
        end
        AL_CHAIN: begin
          if (glb_gnt) begin
            state_q <= AL_CHAIN_WAIT;
          end
        end
        AL_CHAIN_WAIT: begin
          if (glb_rvalid) begin
            word_q  <= glb_rdata;
            state_q <= AL_VERTEX;
          end
        end
        AL_VERTEX: begin
          if (glb_gnt) begin
            state_q <= AL_VERTEX_WAIT;
          end
        end
        AL_VERTEX_WAIT: begin
          if (glb_rvalid) begin
            seq_base_q <= glb_rdata[chain_vertex[1:0]*HSL_VX_W+HSL_VX_SEQ_BASE_LSB+:24];
            next_word_q <= word_q;
            anchor_q <= chain_end_anchor;
            anchor_next_valid_q <= 1'b0;
            anchor_next_q <= 12'd0;
            prev_q_end_q <= chain_q_start;
            prev_r_end_q <= chain_r_start;
            state_q <= AL_REVERSE;
          end
        end

        // Links of the chain are reversed in place, so the anchors can be
        // walked forward without a stack.
        AL_REVERSE: begin
          if (glb_gnt) begin
            state_q <= AL_REVERSE_WAIT;
          end
        end
        AL_REVERSE_WAIT: begin
          if (glb_rvalid) begin
            word_q  <= glb_rdata;
            state_q <= AL_REVERSE_WRITE;
          end
        end
        AL_REVERSE_WRITE: begin
          if (glb_gnt) begin
            anchor_next_valid_q <= 1'b1;
            anchor_next_q       <= anchor_q;
            if (link_entry[HSL_FLT_LINK_PRED_VALID_BIT]) begin
              anchor_q <= link_entry[HSL_FLT_LINK_PRED_LSB+:12];
              state_q  <= AL_REVERSE;
            end else begin
              word_q  <= next_word_q;
              state_q <= AL_FORWARD;
            end
          end
        end
        AL_FORWARD: begin
          if (glb_gnt) begin
            state_q <= AL_FORWARD_WAIT;
          end
        end
        AL_FORWARD_WAIT: begin
          if (glb_rvalid) begin
            link_q_end_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_Q_END_LSB+:HSL_QPOS_W];
            link_r_end_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_R_END_LSB+:HSL_OFFSET_W];
            link_next_valid_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_PRED_VALID_BIT];
            link_next_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_PRED_LSB+:12];
            state_q <= AL_ITEM;
          end
        end
        AL_ITEM: begin
          if (item_ready) begin
            item_count   <= item_count + 16'd1;
            prev_q_end_q <= link_q_end_q;
            prev_r_end_q <= link_r_end_q;
            if (link_next_valid_q) begin
              anchor_q <= link_next_q;
              state_q  <= AL_FORWARD;
            end else if (word_next_valid) begin
              state_q <= AL_NEXT;
            end else begin
              state_q <= AL_FINISH;
            end
          end
        end
        AL_NEXT: begin
          if (glb_gnt) begin
            state_q <= AL_NEXT_WAIT;
          end
        end
        AL_NEXT_WAIT: begin
          if (glb_rvalid) begin
            next_word_q <= glb_rdata;
            state_q     <= AL_BRIDGE_ITEM;
          end
        end
        AL_BRIDGE_ITEM: begin
          // A bridge with nothing on either side is left out.
          if (!item_valid || item_ready) begin
            if (item_valid) begin
              item_count <= item_count + 16'd1;
            end
            cur_q   <= word_next_index;
            word_q  <= next_word_q;
            state_q <= AL_VERTEX;
          end
        end
        default: begin
          if (runs_done_seen && (penalty_count == item_count)) begin
            done_q  <= 1'b1;
            state_q <= AL_IDLE;
          end
        end
      endcase
    end
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_done_seen <= 1'b0;
    end else if (start) begin
      runs_done_seen <= 1'b0;
    end else if (runs_done) begin
      runs_done_seen <= 1'b1;
    end
  end

  // BUFFER REQUESTS
  reg                  req;
  reg                  we;
  reg [        GA-1:0] addr;
  reg [HSL_DATA_W-1:0] wdata;

  always @(*) begin
    req   = 1'b0;
    we    = 1'b0;
    addr  = {GA{1'b0}};
    wdata = {HSL_DATA_W{1'b0}};
    case (state_q)
      AL_BACK: begin
        req  = 1'b1;
        addr = chain_base + {4'd0, cur_q};
      end
      AL_BACK_WRITE: begin
        req = 1'b1;
        we = 1'b1;
        addr = chain_base + {4'd0, cur_q};
        wdata = word_q;
        wdata[HSL_FLT_CW_NEXT_VALID_BIT] = next_valid_q;
        wdata[HSL_FLT_CW_NEXT_LSB+:3] = next_q;
        wdata[HSL_FLT_CW_ON_BEST_BIT] = 1'b1;
      end
      AL_SCAN: begin
        req  = (scan_q != chain_count);
        addr = chain_base + {3'd0, scan_q};
      end
      AL_PATH, AL_CHAIN: begin
        req  = 1'b1;
        addr = chain_base + {4'd0, cur_q};
      end
      AL_NEXT: begin
        req  = 1'b1;
        addr = chain_base + {4'd0, word_next_index};
      end
      AL_BRIDGE: begin
        req  = 1'b1;
        addr = (entry_q == 9'd0) ? chain_base + {4'd0, cur_q} : bridge_addr_q;
      end
      AL_ENTRY: begin
        req  = 1'b1;
        addr = bridge_addr_q + 16'd1 + {9'd0, entry_q[8:2]};
      end
      AL_PACK_WRITE: begin
        req   = (pack_addr_q < region_top);
        we    = 1'b1;
        addr  = pack_addr_q;
        wdata = pack_q;
      end
      AL_HEADER: begin
        req  = 1'b1;
        addr = topo_base;
      end
      AL_VERTEX: begin
        req  = 1'b1;
        addr = vertex_table_q + {2'd0, chain_vertex[15:2]};
      end
      AL_REVERSE, AL_FORWARD: begin
        req  = 1'b1;
        addr = link_base + {6'd0, anchor_q[11:2]};
      end
      AL_REVERSE_WRITE: begin
        req   = 1'b1;
        we    = 1'b1;
        addr  = link_base + {6'd0, anchor_q[11:2]};
        wdata = link_word_reversed;
      end
      default: begin
        req = 1'b0;
      end
    endcase
  end

  assign glb_req   = req;
  assign glb_we    = we;
  assign glb_addr  = addr;
  assign glb_wdata = wdata;
  assign done      = done_q;


endmodule

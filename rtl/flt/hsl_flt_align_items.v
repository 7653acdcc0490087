// Alignment items of the best graph chain, walked chain by chain through an anchor stack.
module hsl_flt_align_items (
    clk,
    rst_n,
    start,
    first_chain,
    link_base,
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
    glb_req,
    glb_we,
    glb_addr,
    glb_wdata,
    glb_gnt,
    glb_rvalid,
    glb_rdata
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;

  // TILE
  input wire start;
  input wire [HSL_CHAIN_IDX_W-1:0] first_chain;
  input wire [HSL_GLB_ADDR_W-1:0] link_base;
  input wire [HSL_GLB_ADDR_W-1:0] chain_base;
  input wire [HSL_GLB_ADDR_W-1:0] topo_base;
  input wire [HSL_SLOT_W-1:0] slot;
  input wire parity;
  input wire release_tile;
  output wire done;
  output reg [HSL_ITEM_ID_W-1:0] item_count;

  // RUN COLLECTION
  output reg runs_start;
  input wire runs_done;
  input wire [HSL_ITEM_ID_W-1:0] penalty_count;

  // ITEMS
  output wire item_valid;
  input wire item_ready;
  output wire [HSL_ITEM_W-1:0] item;

  // BUFFER CLIENT
  output reg glb_req;
  output reg glb_we;
  output reg [HSL_GLB_ADDR_W-1:0] glb_addr;
  output reg [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam integer ANCHOR_W = 12;  // anchor index
  localparam integer STACK_DEPTH = 64;
  localparam integer STACK_ADDR_W = 6;
  localparam integer STACK_COUNT_W = STACK_ADDR_W + 1;
  localparam integer STACK_W = HSL_QPOS_W + HSL_OFFSET_W;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = 3;
  localparam [STACK_COUNT_W-1:0] STACK_LAST = 7'd63;
  localparam [OUT_COUNT_W:0] OUT_ROOM = 4'd4;

  // STATES
  localparam [4:0] IT_IDLE = 5'd0;
  localparam [4:0] IT_HEADER = 5'd1;
  localparam [4:0] IT_HEADER_WAIT = 5'd2;
  localparam [4:0] IT_CHAIN = 5'd3;
  localparam [4:0] IT_CHAIN_WAIT = 5'd4;
  localparam [4:0] IT_VERTEX = 5'd5;
  localparam [4:0] IT_VERTEX_WAIT = 5'd6;
  localparam [4:0] IT_BACK = 5'd7;
  localparam [4:0] IT_BACK_WAIT = 5'd8;
  localparam [4:0] IT_POP = 5'd9;
  localparam [4:0] IT_NEXT = 5'd10;
  localparam [4:0] IT_NEXT_WAIT = 5'd11;
  localparam [4:0] IT_BRIDGE = 5'd12;
  localparam [4:0] IT_REVERSE = 5'd13;
  localparam [4:0] IT_REVERSE_WAIT = 5'd14;
  localparam [4:0] IT_REVERSE_WRITE = 5'd15;
  localparam [4:0] IT_FORWARD = 5'd16;
  localparam [4:0] IT_FORWARD_WAIT = 5'd17;
  localparam [4:0] IT_FINISH = 5'd18;

  reg [4:0] state_q;
  reg done_q;
  reg runs_done_seen_q;
  reg [ANCHOR_W-1:0] cur_q;
  reg [HSL_DATA_W-1:0] chain_q;  // chain word of the chain in work
  reg [HSL_DATA_W-1:0] next_chain_q;  // chain word of the next chain
  reg [GA-1:0] vertex_table_q;
  reg [23:0] seq_base_q;

  // CHAIN WORDS
  wire chain_next_valid;
  wire [2:0] chain_next;
  wire [ANCHOR_W-1:0] chain_next_index;
  wire [HSL_QPOS_W-1:0] chain_q_start;
  wire [HSL_QPOS_W-1:0] chain_q_end;
  wire [HSL_OFFSET_W-1:0] chain_r_start;
  wire [HSL_VERTEX_W-1:0] chain_vertex;
  wire [ANCHOR_W-1:0] chain_end_anchor;
  wire [HSL_QPOS_W-1:0] next_q_start;
  wire [GA-1:0] next_bridge_addr;
  wire [HSL_DIST_W-1:0] next_bridge_dist;

  assign chain_next_valid = chain_q[HSL_FLT_CW_NEXT_VALID_BIT];
  assign chain_next = chain_q[HSL_FLT_CW_NEXT_LSB+:3];
  assign chain_next_index = cur_q + 12'd1 + {9'd0, chain_next};
  assign chain_q_start = chain_q[HSL_CHAIN_Q_START_LSB+:HSL_QPOS_W];
  assign chain_q_end = chain_q[HSL_CHAIN_Q_END_LSB+:HSL_QPOS_W];
  assign chain_r_start = chain_q[HSL_CHAIN_R_START_LSB+:HSL_OFFSET_W];
  assign chain_vertex = chain_q[HSL_CHAIN_VERTEX_LSB+:HSL_VERTEX_W];
  assign chain_end_anchor = chain_q[HSL_CHAIN_END_ANCHOR_LSB+:ANCHOR_W];
  assign next_q_start = next_chain_q[HSL_CHAIN_Q_START_LSB+:HSL_QPOS_W];
  assign next_bridge_addr = next_chain_q[HSL_FLT_CW_BRIDGE_ADDR_LSB+:GA];
  assign next_bridge_dist = next_chain_q[HSL_FLT_CW_BRIDGE_DIST_LSB+:HSL_DIST_W];

  // LINK WORD
  // The last link word read stays, so the links of neighbouring anchors cost
  // no read. It is dropped before a chain's links are reversed in place.
  reg [HSL_DATA_W-1:0] link_q;
  reg [ANCHOR_W-3:0] link_index_q;
  reg link_held_q;
  reg [ANCHOR_W-1:0] anchor_q;
  reg anchor_next_valid_q;
  reg [ANCHOR_W-1:0] anchor_next_q;

  wire link_hit;
  wire [HSL_FLT_LINK_W-1:0] link_entry;
  wire link_pred_valid;
  wire [ANCHOR_W-1:0] link_pred;
  wire [HSL_FLT_LINK_W-1:0] link_reversed;
  wire [HSL_DATA_W-1:0] link_word_reversed;

  assign link_hit = link_held_q && (link_index_q == anchor_q[ANCHOR_W-1:2]);
  assign link_entry = link_q[anchor_q[1:0]*HSL_FLT_LINK_W+:HSL_FLT_LINK_W];
  assign link_pred_valid = link_entry[HSL_FLT_LINK_PRED_VALID_BIT];
  assign link_pred = link_entry[HSL_FLT_LINK_PRED_LSB+:ANCHOR_W];
  assign link_reversed = {
    link_entry[HSL_FLT_LINK_W-1:HSL_FLT_LINK_R_END_LSB], 3'd0, anchor_next_q, anchor_next_valid_q
  };

  genvar e;
  generate
    for (e = 0; e < HSL_FLT_LINKS_PER_WORD; e = e + 1) begin : g_link
      assign link_word_reversed[e*HSL_FLT_LINK_W+:HSL_FLT_LINK_W] = (anchor_q[1:0] == e) ?
          link_reversed : link_q[e*HSL_FLT_LINK_W+:HSL_FLT_LINK_W];
    end
  endgenerate

  // ANCHOR STACK
  reg [STACK_COUNT_W-1:0] stack_count_q;
  wire stack_push;
  wire stack_pop;
  wire stack_last;
  wire [STACK_W-1:0] stack_top;
  wire back_fold;  // a chain too long for the stack

  assign stack_push = (state_q == IT_BACK) && link_hit;
  assign stack_last = (stack_count_q == STACK_LAST);
  assign back_fold  = stack_push && stack_last && link_pred_valid;

  hsl_ram_1r1w #(
      .WIDTH(STACK_W),
      .DEPTH(STACK_DEPTH)
  ) u_stack (
      .clk(clk),
      .rd_en(stack_pop),
      .rd_addr(stack_count_q[STACK_ADDR_W-1:0] - 1'b1),
      .rd_data(stack_top),
      .wr_en(stack_push && !back_fold),
      .wr_addr(stack_count_q[STACK_ADDR_W-1:0]),
      .wr_data({
        link_entry[HSL_FLT_LINK_Q_END_LSB+:HSL_QPOS_W],
        link_entry[HSL_FLT_LINK_R_END_LSB+:HSL_OFFSET_W]
      })
  );

  // ITEM PIPELINE
  // Stage 1 holds an anchor end or a bridge, stage 2 the differences, and the
  // saturated item enters the buffer. An item enters stage 1 only while the
  // buffer has room for it and for every item ahead of it, so no stage waits.
  reg s1_valid_q;
  reg s1_bridge_q;
  reg s1_last_q;
  reg s1_fold_q;  // anchor end from a forward link read
  reg [HSL_QPOS_W-1:0] s1_q_end_q;
  reg [HSL_OFFSET_W-1:0] s1_r_end_q;
  reg [HSL_QPOS_W-1:0] prev_q_end_q;
  reg [HSL_OFFSET_W-1:0] prev_r_end_q;
  reg s2_valid_q;
  reg [HSL_QPOS_W-1:0] s2_q_start_q;
  reg [HSL_QPOS_W-1:0] s2_q_len_q;
  reg [HSL_DIST_W-1:0] s2_p_len_q;
  reg s2_use_path_q;
  reg [GA-1:0] s2_path_addr_q;
  reg [23:0] s2_ref_base_q;
  reg s2_last_q;

  wire [OUT_COUNT_W-1:0] out_count;
  wire [OUT_COUNT_W:0] pipe_items;
  // The buffer always has room for an item that leaves stage 2.
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire room;
  wire [HSL_QPOS_W-1:0] anchor_q_end;
  wire [HSL_OFFSET_W-1:0] anchor_r_end;
  wire bridge_empty;
  wire bridge_fire;
  wire forward_fire;
  wire [LEN_W-1:0] q_len_sat;
  wire [LEN_W-1:0] p_len_sat;
  wire [HSL_ITEM_W-1:0] offer;

  assign pipe_items = {1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, s1_valid_q} +
      {{OUT_COUNT_W{1'b0}}, s2_valid_q};
  assign room = (pipe_items < OUT_ROOM);
  assign stack_pop = (state_q == IT_POP) && (stack_count_q != {STACK_COUNT_W{1'b0}}) && room &&
      !release_tile;
  assign anchor_q_end = s1_fold_q ? s1_q_end_q : stack_top[HSL_OFFSET_W+:HSL_QPOS_W];
  assign anchor_r_end = s1_fold_q ? s1_r_end_q : stack_top[0+:HSL_OFFSET_W];
  assign bridge_empty = (next_q_start == chain_q_end) && (next_bridge_dist == {HSL_DIST_W{1'b0}});
  assign bridge_fire = (state_q == IT_BRIDGE) && room && !release_tile;
  assign forward_fire = (state_q == IT_FORWARD_WAIT) && glb_rvalid && !release_tile;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= stack_pop || (bridge_fire && !bridge_empty) || forward_fire;
      s2_valid_q <= s1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (stack_pop) begin
      s1_bridge_q <= 1'b0;
      s1_fold_q   <= 1'b0;
      s1_last_q   <= (stack_count_q == {{(STACK_COUNT_W - 1) {1'b0}}, 1'b1}) && !chain_next_valid;
    end else if (bridge_fire) begin
      s1_bridge_q <= 1'b1;
      s1_fold_q   <= 1'b0;
      s1_last_q   <= 1'b0;
      s1_q_end_q  <= chain_q_end;
    end else if (forward_fire) begin
      s1_bridge_q <= 1'b0;
      s1_fold_q <= 1'b1;
      s1_last_q   <= !glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_PRED_VALID_BIT] &&
          !chain_next_valid;
      s1_q_end_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_Q_END_LSB+:HSL_QPOS_W];
      s1_r_end_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_R_END_LSB+:HSL_OFFSET_W];
    end
  end

  // A bridge keeps the query end of the chain before it in stage 1, because
  // the chain word moves on to the next chain as the bridge enters.
  always @(posedge clk) begin
    if (s1_valid_q) begin
      s2_last_q <= s1_last_q;
      if (s1_bridge_q) begin
        s2_q_start_q   <= s1_q_end_q;
        s2_q_len_q     <= next_q_start - s1_q_end_q;
        s2_p_len_q     <= next_bridge_dist;
        s2_use_path_q  <= 1'b1;
        s2_path_addr_q <= next_bridge_addr;
        s2_ref_base_q  <= 24'd0;
      end else begin
        s2_q_start_q   <= prev_q_end_q;
        s2_q_len_q     <= anchor_q_end - prev_q_end_q;
        s2_p_len_q     <= {{(HSL_DIST_W - HSL_OFFSET_W) {1'b0}}, anchor_r_end - prev_r_end_q};
        s2_use_path_q  <= 1'b0;
        s2_path_addr_q <= {GA{1'b0}};
        s2_ref_base_q  <= seq_base_q + {8'd0, prev_r_end_q};
      end
    end
  end

  assign q_len_sat = (s2_q_len_q > {{(HSL_QPOS_W - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
      s2_q_len_q[LEN_W-1:0];
  assign p_len_sat = s2_p_len_q;

  assign offer[HSL_ITEM_ID_LSB+:HSL_ITEM_ID_W] = item_count;
  assign offer[HSL_ITEM_EDIT_BIT] = 1'b0;
  assign offer[HSL_ITEM_Q_START_LSB+:HSL_QPOS_W] = s2_q_start_q;
  assign offer[HSL_ITEM_Q_LEN_LSB+:LEN_W] = q_len_sat;
  assign offer[HSL_ITEM_P_LEN_LSB+:LEN_W] = p_len_sat;
  assign offer[HSL_ITEM_PATH_ADDR_LSB+:GA] = s2_path_addr_q;
  assign offer[HSL_ITEM_USE_PATH_BIT] = s2_use_path_q;
  assign offer[HSL_ITEM_REF_BASE_LSB+:HSL_ITEM_REF_BASE_W] = s2_ref_base_q;
  assign offer[HSL_ITEM_FIRST_ROW_LSB+:HSL_ITEM_FIRST_ROW_W] = {HSL_ITEM_FIRST_ROW_W{1'b0}};
  assign offer[HSL_ITEM_ROWS_LSB+:HSL_ITEM_ROWS_W] = {HSL_ITEM_ROWS_W{1'b0}};
  assign offer[HSL_ITEM_RANK_LSB+:HSL_ITEM_RANK_W] = {HSL_ITEM_RANK_W{1'b0}};
  assign offer[HSL_ITEM_PAIR_LSB+:HSL_ITEM_PAIR_W] = {HSL_ITEM_PAIR_W{1'b0}};
  assign offer[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W] = slot;
  assign offer[HSL_ITEM_PARITY_BIT] = parity;
  assign offer[HSL_ITEM_LAST_BIT] = s2_last_q;

  hsl_fifo #(
      .WIDTH(HSL_ITEM_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid_q),
      .in_ready (out_ready),
      .in_data  (offer),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item),
      .count    (out_count)
  );

  // CONTROL
  // A released tile makes no further item, but the items already in the
  // pipeline and the buffer still go out, so the handshake with the
  // scheduler is never broken.
  wire back_request;
  wire pipe_empty;

  assign pipe_empty = !s1_valid_q && !s2_valid_q && !item_valid;

  // The read of the next link word is asked for in the cycle that finds the
  // link outside the held word, and is held in the cycles after it.
  assign back_request = (state_q == IT_BACK) && (!link_hit || (link_pred_valid && !back_fold &&
      (link_pred[ANCHOR_W-1:2] != link_index_q)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= IT_IDLE;
      done_q              <= 1'b0;
      runs_start          <= 1'b0;
      cur_q               <= {ANCHOR_W{1'b0}};
      chain_q             <= {HSL_DATA_W{1'b0}};
      next_chain_q        <= {HSL_DATA_W{1'b0}};
      vertex_table_q      <= {GA{1'b0}};
      seq_base_q          <= 24'd0;
      link_q              <= {HSL_DATA_W{1'b0}};
      link_index_q        <= {(ANCHOR_W - 2) {1'b0}};
      link_held_q         <= 1'b0;
      anchor_q            <= {ANCHOR_W{1'b0}};
      anchor_next_valid_q <= 1'b0;
      anchor_next_q       <= {ANCHOR_W{1'b0}};
      stack_count_q       <= {STACK_COUNT_W{1'b0}};
      prev_q_end_q        <= {HSL_QPOS_W{1'b0}};
      prev_r_end_q        <= {HSL_OFFSET_W{1'b0}};
      item_count          <= {HSL_ITEM_ID_W{1'b0}};
    end else begin
      done_q     <= 1'b0;
      runs_start <= 1'b0;

      if (s2_valid_q) begin
        item_count <= item_count + 1'b1;
      end
      if (s1_valid_q && !s1_bridge_q) begin
        prev_q_end_q <= anchor_q_end;
        prev_r_end_q <= anchor_r_end;
      end
      if (stack_pop) begin
        stack_count_q <= stack_count_q - 1'b1;
      end

      case (state_q)
        IT_IDLE: begin
          if (start) begin
            item_count  <= {HSL_ITEM_ID_W{1'b0}};
            cur_q       <= first_chain;
            link_held_q <= 1'b0;
            state_q     <= IT_HEADER;
          end
        end

        // VERTEX TABLE OF THE BIN
        IT_HEADER: begin
          if (glb_gnt) begin
            state_q <= IT_HEADER_WAIT;
          end
        end
        IT_HEADER_WAIT: begin
          if (glb_rvalid) begin
            vertex_table_q <= topo_base + glb_rdata[HSL_BH_VERTEX_OFF_LSB+5+:GA];
            runs_start     <= 1'b1;
            state_q        <= IT_CHAIN;
          end
        end

        // FIRST CHAIN
        IT_CHAIN: begin
          if (glb_gnt) begin
            state_q <= IT_CHAIN_WAIT;
          end
        end
        IT_CHAIN_WAIT: begin
          if (glb_rvalid) begin
            chain_q <= glb_rdata;
            state_q <= IT_VERTEX;
          end
        end

        // REFERENCE BASE OF THE CHAIN
        IT_VERTEX: begin
          if (glb_gnt) begin
            state_q <= IT_VERTEX_WAIT;
          end
        end
        IT_VERTEX_WAIT: begin
          if (glb_rvalid) begin
            seq_base_q    <= glb_rdata[chain_vertex[1:0]*HSL_VX_W+HSL_VX_SEQ_BASE_LSB+:24];
            anchor_q      <= chain_end_anchor;
            stack_count_q <= {STACK_COUNT_W{1'b0}};
            prev_q_end_q  <= chain_q_start;
            prev_r_end_q  <= chain_r_start;
            state_q       <= IT_BACK;
          end
        end

        // BACK WALK
        IT_BACK: begin
          if (back_fold) begin
            anchor_q            <= chain_end_anchor;
            anchor_next_valid_q <= 1'b0;
            anchor_next_q       <= {ANCHOR_W{1'b0}};
            link_held_q         <= 1'b0;
            stack_count_q       <= {STACK_COUNT_W{1'b0}};
            state_q             <= IT_REVERSE;
          end else if (link_hit) begin
            stack_count_q <= stack_count_q + 1'b1;
            if (link_pred_valid) begin
              anchor_q <= link_pred;
            end else begin
              state_q <= IT_POP;
            end
          end else if (glb_gnt) begin
            state_q <= IT_BACK_WAIT;
          end
        end
        IT_BACK_WAIT: begin
          if (glb_rvalid) begin
            link_q       <= glb_rdata;
            link_index_q <= anchor_q[ANCHOR_W-1:2];
            link_held_q  <= 1'b1;
            state_q      <= IT_BACK;
          end
        end

        // FORWARD ITEMS
        IT_POP: begin
          if (release_tile) begin
            state_q <= IT_FINISH;
          end else if (stack_count_q == {STACK_COUNT_W{1'b0}}) begin
            state_q <= chain_next_valid ? IT_NEXT : IT_FINISH;
          end
        end

        // BRIDGE ITEM
        IT_NEXT: begin
          if (glb_gnt) begin
            state_q <= IT_NEXT_WAIT;
          end
        end
        IT_NEXT_WAIT: begin
          if (glb_rvalid) begin
            next_chain_q <= glb_rdata;
            state_q      <= IT_BRIDGE;
          end
        end
        IT_BRIDGE: begin
          // A bridge with nothing on either side is left out.
          if (release_tile) begin
            state_q <= IT_FINISH;
          end else if (room) begin
            cur_q   <= chain_next_index;
            chain_q <= next_chain_q;
            state_q <= IT_VERTEX;
          end
        end

        // LONG CHAIN
        // Links are reversed in place and read forward, one item per read.
        IT_REVERSE: begin
          if (glb_gnt) begin
            state_q <= IT_REVERSE_WAIT;
          end
        end
        IT_REVERSE_WAIT: begin
          if (glb_rvalid) begin
            link_q  <= glb_rdata;
            state_q <= IT_REVERSE_WRITE;
          end
        end
        IT_REVERSE_WRITE: begin
          if (glb_gnt) begin
            anchor_next_valid_q <= 1'b1;
            anchor_next_q       <= anchor_q;
            if (link_pred_valid) begin
              anchor_q <= link_pred;
              state_q  <= IT_REVERSE;
            end else begin
              state_q <= IT_FORWARD;
            end
          end
        end
        IT_FORWARD: begin
          if (glb_gnt) begin
            state_q <= IT_FORWARD_WAIT;
          end
        end
        IT_FORWARD_WAIT: begin
          if (glb_rvalid) begin
            if (release_tile) begin
              state_q <= IT_FINISH;
            end else if (glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_PRED_VALID_BIT]) begin
              anchor_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_PRED_LSB+:ANCHOR_W];
              state_q  <= IT_FORWARD;
            end else begin
              state_q <= chain_next_valid ? IT_NEXT : IT_FINISH;
            end
          end
        end

        default: begin
          if (pipe_empty && (release_tile || (runs_done_seen_q && (penalty_count == item_count)))) begin
            done_q  <= 1'b1;
            state_q <= IT_IDLE;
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

  // BUFFER REQUESTS
  // A forward read asks only while the buffer has room for its item, and room
  // only grows in that state, so the request is held until its grant.
  wire [ANCHOR_W-3:0] back_word;

  assign back_word = link_hit ? link_pred[ANCHOR_W-1:2] : anchor_q[ANCHOR_W-1:2];

  always @(*) begin
    glb_req   = 1'b0;
    glb_we    = 1'b0;
    glb_addr  = {GA{1'b0}};
    glb_wdata = {HSL_DATA_W{1'b0}};
    case (state_q)
      IT_HEADER: begin
        glb_req  = 1'b1;
        glb_addr = topo_base;
      end
      IT_CHAIN: begin
        glb_req  = 1'b1;
        glb_addr = chain_base + {4'd0, cur_q};
      end
      IT_NEXT: begin
        glb_req  = 1'b1;
        glb_addr = chain_base + {4'd0, chain_next_index};
      end
      IT_VERTEX: begin
        glb_req  = 1'b1;
        glb_addr = vertex_table_q + {2'd0, chain_vertex[15:2]};
      end
      IT_BACK: begin
        glb_req  = back_request;
        glb_addr = link_base + {6'd0, back_word};
      end
      IT_REVERSE: begin
        glb_req  = 1'b1;
        glb_addr = link_base + {6'd0, anchor_q[ANCHOR_W-1:2]};
      end
      IT_FORWARD: begin
        glb_req  = room;
        glb_addr = link_base + {6'd0, anchor_q[ANCHOR_W-1:2]};
      end
      IT_REVERSE_WRITE: begin
        glb_req   = 1'b1;
        glb_we    = 1'b1;
        glb_addr  = link_base + {6'd0, anchor_q[ANCHOR_W-1:2]};
        glb_wdata = link_word_reversed;
      end
      default: begin
        glb_req = 1'b0;
      end
    endcase
  end

endmodule

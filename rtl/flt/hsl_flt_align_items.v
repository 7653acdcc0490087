// Alignment items of the best graph chain, walked chain by chain and anchor by anchor.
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

  // STATES
  localparam [4:0] IT_IDLE = 5'd0;
  localparam [4:0] IT_HEADER = 5'd1;
  localparam [4:0] IT_HEADER_WAIT = 5'd2;
  localparam [4:0] IT_CHAIN = 5'd3;
  localparam [4:0] IT_CHAIN_WAIT = 5'd4;
  localparam [4:0] IT_VERTEX = 5'd5;
  localparam [4:0] IT_VERTEX_WAIT = 5'd6;
  localparam [4:0] IT_REVERSE = 5'd7;
  localparam [4:0] IT_REVERSE_WAIT = 5'd8;
  localparam [4:0] IT_REVERSE_WRITE = 5'd9;
  localparam [4:0] IT_FORWARD = 5'd10;
  localparam [4:0] IT_FORWARD_WAIT = 5'd11;
  localparam [4:0] IT_ITEM = 5'd12;
  localparam [4:0] IT_NEXT = 5'd13;
  localparam [4:0] IT_NEXT_WAIT = 5'd14;
  localparam [4:0] IT_BRIDGE_ITEM = 5'd15;
  localparam [4:0] IT_FINISH = 5'd16;
  localparam [4:0] IT_FORM = 5'd17;
  localparam [4:0] IT_BRIDGE_FORM = 5'd18;

  reg  [           4:0] state_q;
  reg                   done_q;
  reg  [          11:0] cur_q;
  reg  [HSL_DATA_W-1:0] word_q;
  reg  [HSL_DATA_W-1:0] next_word_q;
  reg                   runs_done_seen_q;

  // chain words in use
  wire                  word_next_valid;
  wire [           2:0] word_next;
  wire [          11:0] word_next_index;

  assign word_next_valid = word_q[HSL_FLT_CW_NEXT_VALID_BIT];
  assign word_next = word_q[HSL_FLT_CW_NEXT_LSB+:3];
  assign word_next_index = cur_q + 12'd1 + {9'd0, word_next};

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

  genvar e;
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

  // ITEM FIELDS
  wire                  offer_valid;
  wire                  offer_ready;
  wire [HSL_ITEM_W-1:0] offer;
  reg  [HSL_QPOS_W-1:0] item_q_start;
  reg  [HSL_QPOS_W-1:0] item_q_len;
  reg  [HSL_DIST_W-1:0] item_p_len;
  reg                   item_use_path;
  reg  [          23:0] item_ref_base;
  reg                   item_last;
  wire [     LEN_W-1:0] item_q_sat;
  wire [     LEN_W-1:0] item_p_sat;

  // The fields are formed in a state of their own and registered, so the
  // subtractions and the saturations fall in different cycles.
  reg  [HSL_QPOS_W-1:0] form_q_start_q;
  reg  [HSL_QPOS_W-1:0] form_q_len_q;
  reg  [HSL_DIST_W-1:0] form_p_len_q;
  reg                   form_use_path_q;
  reg  [          23:0] form_ref_base_q;
  reg                   form_last_q;
  reg                   form_empty_q;  // a bridge with nothing on either side

  always @(*) begin
    if (state_q == IT_BRIDGE_FORM) begin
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

  always @(posedge clk) begin
    if ((state_q == IT_FORM) || (state_q == IT_BRIDGE_FORM)) begin
      form_q_start_q  <= item_q_start;
      form_q_len_q    <= item_q_len;
      form_p_len_q    <= item_p_len;
      form_use_path_q <= item_use_path;
      form_ref_base_q <= item_ref_base;
      form_last_q     <= item_last;
      form_empty_q    <= (bridge_gap == 0) && (next_bridge_dist == 0);
    end
  end

  assign item_q_sat = (form_q_len_q > {{(HSL_QPOS_W - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
      form_q_len_q[LEN_W-1:0];
  assign item_p_sat = (form_p_len_q > {{(HSL_DIST_W - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
      form_p_len_q[LEN_W-1:0];

  assign offer[HSL_ITEM_ID_LSB+:HSL_ITEM_ID_W] = item_count;
  assign offer[HSL_ITEM_EDIT_BIT] = 1'b0;
  assign offer[HSL_ITEM_Q_START_LSB+:HSL_QPOS_W] = form_q_start_q;
  assign offer[HSL_ITEM_Q_LEN_LSB+:LEN_W] = item_q_sat;
  assign offer[HSL_ITEM_P_LEN_LSB+:LEN_W] = item_p_sat;
  assign offer[HSL_ITEM_PATH_ADDR_LSB+:GA] = next_bridge_addr;
  assign offer[HSL_ITEM_USE_PATH_BIT] = form_use_path_q;
  assign offer[HSL_ITEM_REF_BASE_LSB+:24] = form_ref_base_q;
  assign offer[HSL_ITEM_FIRST_ROW_LSB+:4] = 4'd0;
  assign offer[HSL_ITEM_ROWS_LSB+:5] = 5'd0;
  assign offer[HSL_ITEM_RANK_LSB+:5] = 5'd0;
  assign offer[HSL_ITEM_PAIR_LSB+:12] = 12'd0;
  assign offer[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W] = slot;
  assign offer[HSL_ITEM_PARITY_BIT] = parity;
  assign offer[HSL_ITEM_LAST_BIT] = form_last_q;
  assign offer_valid = (state_q == IT_ITEM) || ((state_q == IT_BRIDGE_ITEM) && !form_empty_q);

  // The item leaves through a skid buffer, so that its subtractions and
  // saturations end at a register here instead of in the scheduler's intake.
  hsl_skid #(
      .WIDTH(HSL_ITEM_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offer_valid),
      .in_ready (offer_ready),
      .in_data  (offer),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item)
  );

  // CONTROL
  // A released tile stops after the item on offer, so the handshake with the
  // scheduler is never broken, and no longer waits for its runs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= IT_IDLE;
      done_q              <= 1'b0;
      cur_q               <= 12'd0;
      word_q              <= {HSL_DATA_W{1'b0}};
      next_word_q         <= {HSL_DATA_W{1'b0}};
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
      item_count          <= 16'd0;
      runs_start          <= 1'b0;
    end else begin
      done_q     <= 1'b0;
      runs_start <= 1'b0;

      case (state_q)
        IT_IDLE: begin
          if (start) begin
            item_count <= 16'd0;
            cur_q      <= first_chain;
            state_q    <= IT_HEADER;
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

        // NEXT CHAIN
        IT_CHAIN: begin
          if (glb_gnt) begin
            state_q <= IT_CHAIN_WAIT;
          end
        end
        IT_CHAIN_WAIT: begin
          if (glb_rvalid) begin
            word_q  <= glb_rdata;
            state_q <= IT_VERTEX;
          end
        end
        IT_VERTEX: begin
          if (glb_gnt) begin
            state_q <= IT_VERTEX_WAIT;
          end
        end
        IT_VERTEX_WAIT: begin
          if (glb_rvalid) begin
            seq_base_q <= glb_rdata[chain_vertex[1:0]*HSL_VX_W+HSL_VX_SEQ_BASE_LSB+:24];
            next_word_q <= word_q;
            anchor_q <= chain_end_anchor;
            anchor_next_valid_q <= 1'b0;
            anchor_next_q <= 12'd0;
            prev_q_end_q <= chain_q_start;
            prev_r_end_q <= chain_r_start;
            state_q <= IT_REVERSE;
          end
        end

        // Links of the chain are reversed in place, so the anchors can be
        // walked forward without a stack.
        IT_REVERSE: begin
          if (glb_gnt) begin
            state_q <= IT_REVERSE_WAIT;
          end
        end
        IT_REVERSE_WAIT: begin
          if (glb_rvalid) begin
            word_q  <= glb_rdata;
            state_q <= IT_REVERSE_WRITE;
          end
        end
        IT_REVERSE_WRITE: begin
          if (glb_gnt) begin
            anchor_next_valid_q <= 1'b1;
            anchor_next_q       <= anchor_q;
            if (link_entry[HSL_FLT_LINK_PRED_VALID_BIT]) begin
              anchor_q <= link_entry[HSL_FLT_LINK_PRED_LSB+:12];
              state_q  <= IT_REVERSE;
            end else begin
              word_q  <= next_word_q;
              state_q <= IT_FORWARD;
            end
          end
        end

        // ANCHOR ITEMS
        IT_FORWARD: begin
          if (glb_gnt) begin
            state_q <= IT_FORWARD_WAIT;
          end
        end
        IT_FORWARD_WAIT: begin
          if (glb_rvalid) begin
            link_q_end_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_Q_END_LSB+:HSL_QPOS_W];
            link_r_end_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_R_END_LSB+:HSL_OFFSET_W];
            link_next_valid_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_PRED_VALID_BIT];
            link_next_q <= glb_rdata[anchor_q[1:0]*HSL_FLT_LINK_W+HSL_FLT_LINK_PRED_LSB+:12];
            state_q <= IT_FORM;
          end
        end
        IT_FORM: begin
          state_q <= IT_ITEM;
        end
        IT_ITEM: begin
          if (offer_ready) begin
            item_count   <= item_count + 16'd1;
            prev_q_end_q <= link_q_end_q;
            prev_r_end_q <= link_r_end_q;
            if (release_tile) begin
              state_q <= IT_FINISH;
            end else if (link_next_valid_q) begin
              anchor_q <= link_next_q;
              state_q  <= IT_FORWARD;
            end else if (word_next_valid) begin
              state_q <= IT_NEXT;
            end else begin
              state_q <= IT_FINISH;
            end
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
            next_word_q <= glb_rdata;
            state_q     <= IT_BRIDGE_FORM;
          end
        end
        IT_BRIDGE_FORM: begin
          state_q <= IT_BRIDGE_ITEM;
        end
        IT_BRIDGE_ITEM: begin
          // A bridge with nothing on either side is left out.
          if (!offer_valid || offer_ready) begin
            if (offer_valid) begin
              item_count <= item_count + 16'd1;
            end
            cur_q   <= word_next_index;
            word_q  <= next_word_q;
            state_q <= release_tile ? IT_FINISH : IT_VERTEX;
          end
        end

        default: begin
          if (!item_valid && (release_tile || (runs_done_seen_q && (penalty_count == item_count)))) begin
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
        glb_addr = chain_base + {4'd0, word_next_index};
      end
      IT_VERTEX: begin
        glb_req  = 1'b1;
        glb_addr = vertex_table_q + {2'd0, chain_vertex[15:2]};
      end
      IT_REVERSE, IT_FORWARD: begin
        glb_req  = 1'b1;
        glb_addr = link_base + {6'd0, anchor_q[11:2]};
      end
      IT_REVERSE_WRITE: begin
        glb_req   = 1'b1;
        glb_we    = 1'b1;
        glb_addr  = link_base + {6'd0, anchor_q[11:2]};
        glb_wdata = link_word_reversed;
      end
      default: begin
        glb_req = 1'b0;
      end
    endcase
  end

endmodule

// Best graph chain walk, mapping quality, record path and the hand-over to the item walk.
module hsl_flt_align (
    clk,
    rst_n,
    start,
    chain_count,
    best_score,
    best_index,
    second_valid,
    second_in,
    link_base,
    chain_base,
    region_top,
    topo_base,
    slot,
    parity,
    release_tile,
    done,
    unmapped,
    no_second,
    second_score,
    mapq,
    query_start,
    query_end,
    ref_start,
    ref_end,
    path_count,
    best_chains,
    item_count,
    area_base,
    path_overflow,
    runs_start,
    runs_addr,
    runs_word,
    runs_fill,
    runs_done,
    penalty_count,
    item_valid,
    item_ready,
    item,
    links_idle,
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
    link_rd_data,
    vertex_req,
    vertex_addr,
    vertex_gnt,
    vertex_rvalid,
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
  input wire [HSL_CHAIN_CNT_W-1:0] chain_count;
  input wire [HSL_SCORE_W-1:0] best_score;
  input wire [HSL_CHAIN_IDX_W-1:0] best_index;
  input wire second_valid;
  input wire [HSL_SCORE_W-1:0] second_in;
  input wire [HSL_GLB_ADDR_W-1:0] link_base;
  input wire [HSL_GLB_ADDR_W-1:0] chain_base;
  input wire [HSL_GLB_ADDR_W-1:0] region_top;
  input wire [HSL_GLB_ADDR_W-1:0] topo_base;
  input wire [HSL_SLOT_W-1:0] slot;
  input wire parity;
  input wire release_tile;
  output wire done;

  // RECORD FIELDS
  output reg unmapped;
  output reg no_second;
  output reg [HSL_SCORE_W-1:0] second_score;
  output reg [HSL_MAPQ_W-1:0] mapq;
  output reg [HSL_QPOS_W-1:0] query_start;
  output reg [HSL_QPOS_W-1:0] query_end;
  output reg [HSL_OFFSET_W-1:0] ref_start;
  output reg [HSL_OFFSET_W-1:0] ref_end;
  output reg [HSL_RH_COUNT_W-1:0] path_count;
  output reg [HSL_RH_CHAIN_COUNT_W-1:0] best_chains;
  output wire [HSL_ITEM_ID_W-1:0] item_count;
  output reg [HSL_GLB_ADDR_W-1:0] area_base;
  output reg path_overflow;

  // RUN COLLECTION
  output wire runs_start;
  output wire [HSL_GLB_ADDR_W-1:0] runs_addr;
  output wire [HSL_DATA_W-1:0] runs_word;
  output wire [HSL_REC_FILL_W-1:0] runs_fill;
  input wire runs_done;
  input wire [HSL_ITEM_ID_W-1:0] penalty_count;

  // ITEMS
  output wire item_valid;
  input wire item_ready;
  output wire [HSL_ITEM_W-1:0] item;

  // LINKS AND LISTS
  input wire links_idle;
  output wire chain_wr_en;
  output wire [HSL_ANCHOR_IDX_W-1:0] chain_wr_addr;
  output wire [HSL_ANCHOR_IDX_W-1:0] chain_wr_data;
  output wire chain_rd_en;
  output wire [HSL_ANCHOR_IDX_W-1:0] chain_rd_addr;
  input wire [HSL_ANCHOR_IDX_W-1:0] chain_rd_data;
  output wire list_rd_en;
  output wire [HSL_ANCHOR_IDX_W-1:0] list_rd_addr;
  input wire [HSL_ANCHOR_IDX_W-1:0] list_rd_data;
  output wire link_rd_en;
  output wire [HSL_ANCHOR_IDX_W-1:0] link_rd_addr;
  input wire [HSL_FLT_LINK_W-1:0] link_rd_data;

  // VERTEX CLIENT OF THE ITEM WALK
  output wire vertex_req;
  output wire [HSL_GLB_ADDR_W-1:0] vertex_addr;
  input wire vertex_gnt;
  input wire vertex_rvalid;

  // BUFFER CLIENT
  output wire glb_req;
  output wire glb_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  localparam integer GA = HSL_GLB_ADDR_W;

  // STATES
  localparam [4:0] AL_IDLE = 5'd0;
  localparam [4:0] AL_BACK = 5'd1;
  localparam [4:0] AL_BACK_WAIT = 5'd2;
  localparam [4:0] AL_BACK_WRITE = 5'd3;
  localparam [4:0] AL_MAPQ = 5'd4;
  localparam [4:0] AL_MAPQ_WAIT = 5'd5;
  localparam [4:0] AL_PATH = 5'd6;
  localparam [4:0] AL_PATH_WAIT = 5'd7;
  localparam [4:0] AL_BRIDGE = 5'd8;
  localparam [4:0] AL_BRIDGE_WAIT = 5'd9;
  localparam [4:0] AL_ENTRY = 5'd10;
  localparam [4:0] AL_ENTRY_WAIT = 5'd11;
  localparam [4:0] AL_PUSH = 5'd12;
  localparam [4:0] AL_PACK_WRITE = 5'd13;
  localparam [4:0] AL_ITEMS = 5'd14;
  localparam [4:0] AL_ITEMS_WAIT = 5'd15;
  localparam [4:0] AL_LINKS = 5'd16;

  reg  [           4:0] state_q;
  reg  [           4:0] return_q;
  reg                   done_q;
  reg  [          11:0] cur_q;
  reg  [          11:0] first_q;
  reg                   next_valid_q;
  reg  [           2:0] next_q;
  reg  [HSL_DATA_W-1:0] word_q;
  reg                   mapq_start_q;

  // chain words in use
  wire                  word_pred_valid;
  wire [           2:0] word_pred;

  assign word_pred_valid = word_q[HSL_FLT_CW_GPRED_VALID_BIT];
  assign word_pred = word_q[HSL_FLT_CW_GPRED_LSB+:3];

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

  // CURRENT CHAIN
  wire [  HSL_QPOS_W-1:0] chain_q_start;
  wire [HSL_OFFSET_W-1:0] chain_r_start;

  assign chain_q_start = word_q[HSL_CHAIN_Q_START_LSB+:HSL_QPOS_W];
  assign chain_r_start = word_q[HSL_CHAIN_R_START_LSB+:HSL_OFFSET_W];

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

  // ITEM WALK HAND-OVER
  wire          items_done;
  wire          items_req;
  wire [GA-1:0] items_addr;
  reg           items_start_q;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= AL_IDLE;
      return_q          <= AL_IDLE;
      done_q            <= 1'b0;
      cur_q             <= 12'd0;
      first_q           <= 12'd0;
      next_valid_q      <= 1'b0;
      next_q            <= 3'd0;
      word_q            <= {HSL_DATA_W{1'b0}};
      mapq_start_q      <= 1'b0;
      items_start_q     <= 1'b0;
      pack_q            <= {HSL_DATA_W{1'b0}};
      pack_fill_q       <= 4'd0;
      pack_addr_q       <= {GA{1'b0}};
      bridge_addr_q     <= {GA{1'b0}};
      bridge_vertices_q <= 9'd0;
      entry_q           <= 9'd0;
      entry_word_q      <= {HSL_DATA_W{1'b0}};
      unmapped          <= 1'b0;
      no_second         <= 1'b0;
      second_score      <= {HSL_SCORE_W{1'b0}};
      mapq              <= {HSL_MAPQ_W{1'b0}};
      query_start       <= {HSL_QPOS_W{1'b0}};
      query_end         <= {HSL_QPOS_W{1'b0}};
      ref_start         <= {HSL_OFFSET_W{1'b0}};
      ref_end           <= {HSL_OFFSET_W{1'b0}};
      path_count        <= 32'd0;
      best_chains       <= 16'd0;
      area_base         <= {GA{1'b0}};
      path_overflow     <= 1'b0;
    end else begin
      done_q        <= 1'b0;
      mapq_start_q  <= 1'b0;
      items_start_q <= 1'b0;

      // packer
      if (push) begin
        pack_q      <= pack_next;
        pack_fill_q <= pack_fill_q + 4'd1;
        path_count  <= path_count + 32'd1;
      end

      case (state_q)
        AL_IDLE: begin
          if (start) begin
            unmapped      <= (chain_count == 13'd0);
            no_second     <= !second_valid;
            second_score  <= second_valid ? second_in : {HSL_SCORE_W{1'b0}};
            mapq          <= {HSL_MAPQ_W{1'b0}};
            query_start   <= {HSL_QPOS_W{1'b0}};
            query_end     <= {HSL_QPOS_W{1'b0}};
            ref_start     <= {HSL_OFFSET_W{1'b0}};
            ref_end       <= {HSL_OFFSET_W{1'b0}};
            path_count    <= 32'd0;
            best_chains   <= 16'd0;
            path_overflow <= 1'b0;
            area_base     <= chain_base + {3'd0, chain_count};
            pack_addr_q   <= chain_base + {3'd0, chain_count} + 16'd2;
            pack_q        <= {HSL_DATA_W{1'b0}};
            pack_fill_q   <= 4'd0;
            cur_q         <= best_index;
            next_valid_q  <= 1'b0;
            next_q        <= 3'd0;
            if (chain_count == 13'd0) begin
              no_second    <= 1'b0;
              second_score <= {HSL_SCORE_W{1'b0}};
              area_base    <= link_base;
              done_q       <= 1'b1;
            end else begin
              state_q <= AL_LINKS;
            end
          end
        end

        // The chain list is the list walk's queue until the walk is idle.
        AL_LINKS: begin
          if (links_idle) begin
            state_q <= AL_BACK;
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
              state_q     <= AL_MAPQ;
            end
          end
        end

        // MAPPING QUALITY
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
              return_q <= AL_ITEMS;
            end
            state_q <= (pack_fill_q == 4'd7) ? AL_PACK_WRITE :
                (glb_rdata[HSL_FLT_CW_NEXT_VALID_BIT] ? AL_BRIDGE : AL_ITEMS);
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
        AL_ITEMS: begin
          items_start_q <= 1'b1;
          state_q       <= AL_ITEMS_WAIT;
        end
        default: begin
          if (items_done) begin
            done_q  <= 1'b1;
            state_q <= AL_IDLE;
          end
        end
      endcase
    end
  end

  // ITEM WALK
  // The runs start in the packer's last, partly filled word.
  assign runs_addr = pack_addr_q;
  assign runs_word = pack_q;
  assign runs_fill = pack_fill_q[2:0];

  // CHAIN LIST
  // The k-th chain of the back-pointer walk goes to word 4,095 - k, so the
  // best graph chain lies in forward order up to the last word.
  assign chain_wr_en = (state_q == AL_BACK_WRITE) && glb_gnt;
  assign chain_wr_addr = ~best_chains[HSL_ANCHOR_IDX_W-1:0];
  assign chain_wr_data = cur_q;

  hsl_flt_align_items u_items (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (items_start_q),
      .list_first   (-best_chains[HSL_ANCHOR_IDX_W-1:0]),
      .list_count   (best_chains[HSL_ANCHOR_CNT_W-1:0]),
      .chain_base   (chain_base),
      .topo_base    (topo_base),
      .slot         (slot),
      .parity       (parity),
      .release_tile (release_tile),
      .done         (items_done),
      .item_count   (item_count),
      .runs_start   (runs_start),
      .runs_done    (runs_done),
      .penalty_count(penalty_count),
      .item_valid   (item_valid),
      .item_ready   (item_ready),
      .item         (item),
      .chain_rd_en  (chain_rd_en),
      .chain_rd_addr(chain_rd_addr),
      .chain_rd_data(chain_rd_data),
      .list_rd_en   (list_rd_en),
      .list_rd_addr (list_rd_addr),
      .list_rd_data (list_rd_data),
      .link_rd_en   (link_rd_en),
      .link_rd_addr (link_rd_addr),
      .link_rd_data (link_rd_data),
      .glb_req      (items_req),
      .glb_addr     (items_addr),
      .glb_gnt      (glb_gnt),
      .glb_rvalid   (glb_rvalid),
      .vertex_req   (vertex_req),
      .vertex_addr  (vertex_addr),
      .vertex_gnt   (vertex_gnt),
      .vertex_rvalid(vertex_rvalid),
      .glb_rdata    (glb_rdata)
  );

  // BUFFER REQUESTS
  // The item walk has the port to itself once the record path is written.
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
      AL_PATH: begin
        req  = 1'b1;
        addr = chain_base + {4'd0, cur_q};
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
      AL_ITEMS_WAIT: begin
        req  = items_req;
        addr = items_addr;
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

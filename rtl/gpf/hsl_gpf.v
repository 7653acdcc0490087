// Graph path finder: chain pairs, shortest-k searches, bubble paths and path records.
module hsl_gpf #(
    parameter integer ROWS = 16
) (
    clk,
    rst_n,
    cmd_job_ctx,
    seq_xcmd,
    seq_gpf_cmd_valid,
    gpf_seq_cmd_ready,
    gpf_seq_done_valid,
    seq_gpf_done_ready,
    seq_gpf_swap,
    glb_req,
    glb_we,
    glb_addr,
    glb_wdata,
    glb_gnt,
    glb_rvalid,
    glb_rdata,
    flt_gpf_chain_count,
    flt_gpf_chain_closed,
    flt_gpf_overflow,
    gpf_flt_pair_valid,
    flt_gpf_pair_ready,
    gpf_flt_pair,
    gpf_flt_overflow,
    gpf_prf_heap_occ,
    gpf_prf_heap_full
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;
  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_XCMD_W-1:0] seq_xcmd;  // status field unused
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_gpf_cmd_valid;
  output wire gpf_seq_cmd_ready;
  output wire gpf_seq_done_valid;
  input wire seq_gpf_done_ready;
  input wire seq_gpf_swap;
  output wire glb_req;
  output wire glb_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;
  input wire [HSL_CHAIN_CNT_W-1:0] flt_gpf_chain_count;
  input wire flt_gpf_chain_closed;
  input wire flt_gpf_overflow;
  output wire gpf_flt_pair_valid;
  input wire flt_gpf_pair_ready;
  output wire [HSL_PAIR_W-1:0] gpf_flt_pair;
  output wire gpf_flt_overflow;
  output wire [HSL_HEAP_OCC_W-1:0] gpf_prf_heap_occ;
  output wire gpf_prf_heap_full;

  // SIZES
  // The small build's topology half holds at most 13 banks of 8 KiB, so
  // fewer than 16,384 vertex entries fit and the table is sized for that.
  localparam integer DIST_VERTICES = (ROWS > 4) ? 65536 : 16384;
  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer HIST = HSL_KGC_MAX;
  localparam integer HIST_W = 3;
  localparam [HSL_PAIR_PATHS_W-1:0] LISTED = HSL_PAIR_CODES[HSL_PAIR_PATHS_W-1:0];

  // STATES
  localparam [5:0] ST_IDLE = 6'd0;
  localparam [5:0] ST_HEADER = 6'd1;
  localparam [5:0] ST_HEADER_WAIT = 6'd2;
  localparam [5:0] ST_CHAIN = 6'd3;
  localparam [5:0] ST_CHAIN_WAIT = 6'd6;
  localparam [5:0] ST_PAIR = 6'd4;
  localparam [5:0] ST_GAP = 6'd5;
  localparam [5:0] ST_PROBE = 6'd7;
  localparam [5:0] ST_PROBE_WAIT = 6'd8;
  localparam [5:0] ST_BUBBLE = 6'd9;
  localparam [5:0] ST_INDEX_HEADER = 6'd10;
  localparam [5:0] ST_INDEX_HEADER_WAIT = 6'd11;
  localparam [5:0] ST_SEARCH = 6'd14;
  localparam [5:0] ST_SEARCH_WAIT = 6'd15;
  localparam [5:0] ST_RECORD = 6'd16;
  localparam [5:0] ST_RECORD_WAIT = 6'd17;
  localparam [5:0] ST_RESULT = 6'd18;
  localparam [5:0] ST_DONE = 6'd19;
  localparam [5:0] ST_BOOT = 6'd20;  // first cycle out of reset, takes no command

  reg  [           5:0] state_q;
  reg  [           5:0] record_return_q;  // where a record write goes back to

  // COMMAND
  // Field views of wide buses, of which only a few fields are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  HSL_OP_W-1:0] cmd_op;
  wire [HSL_TCTX_W-1:0] cmd_tctx;
  wire [HSL_SLOT_W-1:0] cmd_slot;
  wire [HSL_JCTX_W-1:0] cmd_job;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  cmd_accept;

  assign cmd_op = seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W];
  assign cmd_tctx = seq_xcmd[HSL_XCMD_TCTX_LSB+:HSL_TCTX_W];
  assign cmd_slot = cmd_tctx[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W];
  // Slot 3 does not exist, so it reads slot 2 rather than past the bus.
  assign cmd_job = (cmd_slot == 2'd0) ? cmd_job_ctx[0+:HSL_JCTX_W] :
      (cmd_slot == 2'd1) ? cmd_job_ctx[HSL_JCTX_W+:HSL_JCTX_W] :
      cmd_job_ctx[2*HSL_JCTX_W+:HSL_JCTX_W];
  assign cmd_accept = seq_gpf_cmd_valid && (state_q == ST_IDLE);

  // TILE PARAMETERS
  reg [HSL_K_W-1:0] k_q;
  reg [HSL_KGC_W-1:0] kgc_q;
  reg [HSL_GAP_W-1:0] max_gap_q;
  reg [7:0] factor_q;
  reg [15:0] slack_q;
  reg [GA-1:0] topo_base_q;
  reg [GA-1:0] region_end_q;
  reg [GA-1:0] chain_base_q;

  // BIN HEADER
  reg [GA-1:0] vertex_base_q;
  reg [GA-1:0] edge_base_q;
  reg [GA-1:0] bubble_base_q;
  reg [GA-1:0] index_base_q;
  reg [31:0] paths_offset_q;

  // CHAIN HISTORY
  reg [HSL_ANCHOR_IDX_W-1:0] hist_index_q[0:HIST-1];
  reg [HSL_VERTEX_W-1:0] hist_vertex_q[0:HIST-1];
  reg [HSL_QPOS_W-1:0] hist_q_end_q[0:HIST-1];
  reg [HSL_OFFSET_W-1:0] hist_r_end_q[0:HIST-1];
  reg [HIST_W-1:0] hist_head_q;
  reg [HSL_KGC_W-1:0] hist_count_q;

  // CURRENT CHAIN (b)
  reg [HSL_ANCHOR_IDX_W-1:0] b_index_q;
  reg [HSL_VERTEX_W-1:0] b_vertex_q;
  reg [HSL_QPOS_W-1:0] b_q_start_q;
  reg [HSL_OFFSET_W-1:0] b_r_start_q;
  reg [HSL_QPOS_W-1:0] b_q_end_q;
  reg [HSL_OFFSET_W-1:0] b_r_end_q;
  reg [HSL_KGC_W-1:0] pairs_q;  // predecessors b pairs with
  reg [HSL_KGC_W-1:0] pair_q;  // p of the pair in work

  // CURRENT PAIR (a)
  reg [HSL_ANCHOR_IDX_W-1:0] a_index_q;
  reg [HSL_VERTEX_W-1:0] a_vertex_q;
  reg [HSL_QPOS_W-1:0] a_q_end_q;
  reg [HSL_OFFSET_W-1:0] a_r_end_q;

  // PAIR RESULT
  reg [HSL_PAIR_PATHS_W-1:0] stored_q;
  reg truncated_q;
  reg bubble_q;
  reg [HSL_ROW_ID_W-1:0] first_row_q;
  reg [GA-1:0] first_record_q;
  reg [HSL_DIST_W-1:0] first_dist_q;
  reg [HSL_PAIR_CODES*HSL_PREC_CODE_W-1:0] words_q;  // length codes of records 0 to 3
  reg [GA-1:0] last_record_q;
  reg [GA-1:0] free_q;
  reg result_valid_q;
  reg searched_q;  // the pair ran a search, so its flags count
  reg overflow_q;  // a record found the IR half full, the tile ends
  reg flt_full_q;  // the filter's lower half is full, the tile ends
  reg chains_open_q;  // the filter's chain signals belong to this tile

  // RECORD REQUEST
  reg [8:0] record_vertices_q;
  reg record_reverse_q;
  reg record_start_q;

  // PAIR THRESHOLD
  reg limit_start_q;
  wire limit_done;
  wire gap_fail;
  wire [20:0] limit;

  // SUBMODULE WIRES
  wire search_start;
  wire search_path_taken;
  wire search_abort;
  wire pair_truncated;
  wire search_done;
  wire search_truncated;
  wire [4:0] search_found;
  wire search_path_valid;
  wire [8:0] search_path_vertices;
  wire search_path_we;
  wire [7:0] search_path_index;
  wire [HSL_VERTEX_W-1:0] search_path_vertex;
  wire search_cache_valid;
  wire [GA-1:0] search_cache_addr;
  wire hint_flush;
  wire [1:0] hint_valid;
  wire [HSL_VERTEX_W-1:0] hint_first;
  wire [HSL_VERTEX_W-1:0] hint_second;

  wire main_cache_valid;
  wire [GA-1:0] main_cache_addr;
  wire main_cache_ready;
  wire bubble_cache_ready;
  wire search_cache_ready;
  wire rec_cache_ready;
  wire cache_resp_valid;
  wire [HSL_DATA_W-1:0] cache_resp_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire cache_glb_req;  // seen by the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */
  wire rec_glb_gnt;

  wire bubble_abort;
  wire bubble_lookup_done;
  wire bubble_found;
  wire [HSL_ROW_ID_W-1:0] bubble_first_row;
  wire bubble_record_valid;
  wire [8:0] bubble_record_vertices;
  wire [4:0] bubble_rank;
  wire bubble_record_taken;
  wire bubble_list_done;
  wire bubble_path_we;
  wire [7:0] bubble_path_index;
  wire [HSL_VERTEX_W-1:0] bubble_path_vertex;
  wire bubble_cache_valid;
  wire [GA-1:0] bubble_cache_addr;

  wire rec_busy;
  wire rec_done;
  wire [HSL_DIST_W-1:0] rec_distance;
  wire rec_cache_valid;
  wire [GA-1:0] rec_cache_addr;
  wire rec_glb_req;
  wire [GA-1:0] rec_glb_addr;
  wire [HSL_DATA_W-1:0] rec_glb_wdata;
  wire path_we;
  wire [7:0] path_index;
  wire [HSL_VERTEX_W-1:0] path_vertex;

  // CHAIN INTAKE
  // Chain n is read from the chain table once the filter has written it.
  // The read bypasses the arc cache, because every tile rewrites the table.
  reg  [HSL_CHAIN_CNT_W-1:0] next_chain_q;
  wire                       chain_ready;
  wire                       chains_done;
  wire                       chain_read_gnt;
  wire                       chain_read_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    HSL_CHAIN_W-1:0] in_chain;  // score and anchor fields unused
  /* verilator lint_on UNUSEDSIGNAL */

  assign chain_ready = (next_chain_q < flt_gpf_chain_count);
  assign chains_done = flt_gpf_chain_closed && (next_chain_q == flt_gpf_chain_count);
  assign in_chain = glb_rdata[0+:HSL_CHAIN_W];

  // WORD FIELDS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_DATA_W-1:0] word;  // header fields only
  wire [5:0] pairs_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign word = cache_resp_data;

  // PAIRING
  assign pair_truncated = truncated_q || (searched_q && search_truncated);
  assign pairs_next = {2'd0, hist_count_q} < {2'd0, kgc_q} ? {2'd0, hist_count_q} : {2'd0, kgc_q};

  // A record needs its header word and one word per four vertices.
  wire [GA-1:0] record_words;
  wire [HSL_PREC_CODE_W-1:0] record_code;  // record words less 2
  wire record_fits;

  assign record_words = 16'd1 + {9'd0, record_vertices_q[8:2]} + {15'd0, (record_vertices_q[1:0] != 2'd0)};
  assign record_code = record_words[HSL_PREC_CODE_W-1:0] - 6'd2;
  assign record_fits = ({1'b0, free_q} + {1'b0, record_words}) <= {1'b0, region_end_q};

  // PREDECESSOR SLOT
  wire [HIST_W-1:0] a_slot;

  assign a_slot = hist_head_q - 3'd1 - pair_q[HIST_W-1:0];

  // MAIN CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= ST_BOOT;
      record_return_q   <= ST_IDLE;
      k_q               <= {HSL_K_W{1'b0}};
      kgc_q             <= {HSL_KGC_W{1'b0}};
      max_gap_q         <= {HSL_GAP_W{1'b0}};
      factor_q          <= 8'd0;
      slack_q           <= 16'd0;
      topo_base_q       <= {GA{1'b0}};
      region_end_q      <= {GA{1'b0}};
      chain_base_q      <= {GA{1'b0}};
      next_chain_q      <= {HSL_CHAIN_CNT_W{1'b0}};
      vertex_base_q     <= {GA{1'b0}};
      edge_base_q       <= {GA{1'b0}};
      bubble_base_q     <= {GA{1'b0}};
      index_base_q      <= {GA{1'b0}};
      paths_offset_q    <= 32'd0;
      hist_head_q       <= {HIST_W{1'b0}};
      hist_count_q      <= {HSL_KGC_W{1'b0}};
      b_index_q         <= {HSL_ANCHOR_IDX_W{1'b0}};
      b_vertex_q        <= {HSL_VERTEX_W{1'b0}};
      b_q_start_q       <= {HSL_QPOS_W{1'b0}};
      b_r_start_q       <= {HSL_OFFSET_W{1'b0}};
      b_q_end_q         <= {HSL_QPOS_W{1'b0}};
      b_r_end_q         <= {HSL_OFFSET_W{1'b0}};
      pairs_q           <= {HSL_KGC_W{1'b0}};
      pair_q            <= {HSL_KGC_W{1'b0}};
      a_index_q         <= {HSL_ANCHOR_IDX_W{1'b0}};
      a_vertex_q        <= {HSL_VERTEX_W{1'b0}};
      a_q_end_q         <= {HSL_QPOS_W{1'b0}};
      a_r_end_q         <= {HSL_OFFSET_W{1'b0}};
      stored_q          <= {HSL_PAIR_PATHS_W{1'b0}};
      truncated_q       <= 1'b0;
      bubble_q          <= 1'b0;
      first_row_q       <= {HSL_ROW_ID_W{1'b0}};
      first_record_q    <= {GA{1'b0}};
      first_dist_q      <= {HSL_DIST_W{1'b0}};
      words_q           <= {(HSL_PAIR_CODES * HSL_PREC_CODE_W) {1'b0}};
      last_record_q     <= {GA{1'b0}};
      free_q            <= {GA{1'b0}};
      result_valid_q    <= 1'b0;
      searched_q        <= 1'b0;
      overflow_q        <= 1'b0;
      flt_full_q        <= 1'b0;
      chains_open_q     <= 1'b0;
      record_vertices_q <= 9'd0;
      record_reverse_q  <= 1'b0;
      record_start_q    <= 1'b0;
      limit_start_q     <= 1'b0;
    end else begin
      record_start_q <= 1'b0;
      limit_start_q  <= 1'b0;

      case (state_q)

        // TILE START
        ST_IDLE: begin
          if (cmd_accept) begin
            k_q <= cmd_job[HSL_JD_K_LSB+:HSL_K_W];
            kgc_q <= cmd_job[HSL_JD_KGC_LSB+:HSL_KGC_W];
            max_gap_q <= cmd_job[HSL_JD_MAX_GAP_LSB+:HSL_GAP_W];
            factor_q <= cmd_job[HSL_JD_THRESH_LSB+:8];
            slack_q <= cmd_job[HSL_JD_SLACK_LSB+:HSL_JD_SLACK_W];
            topo_base_q <= cmd_tctx[HSL_TCTX_TOPO_BASE_LSB+:GA];
            free_q       <= cmd_tctx[HSL_TCTX_IR_BASE_LSB+:GA] +
                {1'b0, cmd_tctx[HSL_TCTX_IR_WORDS_LSB+1+:GA-1]};
            region_end_q <= cmd_tctx[HSL_TCTX_IR_BASE_LSB+:GA] + cmd_tctx[HSL_TCTX_IR_WORDS_LSB+:GA];
            chain_base_q <= cmd_tctx[HSL_TCTX_IR_BASE_LSB+:GA] +
                {5'd0, cmd_tctx[HSL_TCTX_ANCHORS_LSB+2+:HSL_ANCHOR_CNT_W-2]} +
                {15'd0, (cmd_tctx[HSL_TCTX_ANCHORS_LSB+:2] != 2'd0)};
            next_chain_q <= {HSL_CHAIN_CNT_W{1'b0}};
            hist_head_q <= {HIST_W{1'b0}};
            hist_count_q <= {HSL_KGC_W{1'b0}};
            overflow_q <= 1'b0;
            flt_full_q <= 1'b0;
            state_q <= (cmd_op == HSL_OP_LC) ? ST_HEADER : ST_DONE;
          end
        end
        ST_HEADER: begin
          if (main_cache_ready) begin
            state_q <= ST_HEADER_WAIT;
          end
        end
        ST_HEADER_WAIT: begin
          if (cache_resp_valid) begin
            vertex_base_q  <= topo_base_q + word[HSL_BH_VERTEX_OFF_LSB+5+:GA];
            edge_base_q    <= topo_base_q + word[HSL_BH_EDGE_OFF_LSB+5+:GA];
            bubble_base_q  <= topo_base_q + word[HSL_BH_BUBBLE_OFF_LSB+5+:GA];
            paths_offset_q <= word[HSL_BH_PATHS_OFF_LSB+:32];
            state_q        <= ST_INDEX_HEADER;
          end
        end
        ST_INDEX_HEADER: begin
          if (main_cache_ready) begin
            state_q <= ST_INDEX_HEADER_WAIT;
          end
        end
        ST_INDEX_HEADER_WAIT: begin
          if (cache_resp_valid) begin
            index_base_q  <= topo_base_q + word[HSL_BH_BUBBLE_INDEX_OFF_LSB-HSL_DATA_W+5+:GA];
            chains_open_q <= 1'b1;
            state_q       <= ST_CHAIN;
          end
        end

        // CHAINS AND PAIRS
        ST_CHAIN: begin
          if (chain_read_gnt) begin
            state_q <= ST_CHAIN_WAIT;
          end else if (chains_done) begin
            state_q <= ST_DONE;
          end
        end
        ST_CHAIN_WAIT: begin
          if (chain_read_valid) begin
            b_index_q    <= next_chain_q[HSL_ANCHOR_IDX_W-1:0];
            b_vertex_q   <= in_chain[HSL_CHAIN_VERTEX_LSB+:HSL_VERTEX_W];
            b_q_start_q  <= in_chain[HSL_CHAIN_Q_START_LSB+:HSL_QPOS_W];
            b_r_start_q  <= in_chain[HSL_CHAIN_R_START_LSB+:HSL_OFFSET_W];
            b_q_end_q    <= in_chain[HSL_CHAIN_Q_END_LSB+:HSL_QPOS_W];
            b_r_end_q    <= in_chain[HSL_CHAIN_R_END_LSB+:HSL_OFFSET_W];
            next_chain_q <= next_chain_q + 13'd1;
            pairs_q      <= pairs_next[HSL_KGC_W-1:0];
            pair_q       <= {HSL_KGC_W{1'b0}};
            state_q      <= ST_PAIR;
          end
        end
        ST_PAIR: begin
          if (pair_q == pairs_q) begin
            hist_head_q <= hist_head_q + 3'd1;
            hist_count_q <= (hist_count_q == HIST[HSL_KGC_W-1:0]) ? hist_count_q : hist_count_q + 4'd1;
            state_q <= ST_CHAIN;
          end else begin
            a_index_q      <= hist_index_q[a_slot];
            a_vertex_q     <= hist_vertex_q[a_slot];
            a_q_end_q      <= hist_q_end_q[a_slot];
            a_r_end_q      <= hist_r_end_q[a_slot];
            stored_q       <= {HSL_PAIR_PATHS_W{1'b0}};
            truncated_q    <= 1'b0;
            bubble_q       <= 1'b0;
            first_row_q    <= {HSL_ROW_ID_W{1'b0}};
            first_record_q <= (overflow_q || flt_full_q) ? {GA{1'b0}} : free_q;
            first_dist_q   <= {HSL_DIST_W{1'b0}};
            words_q        <= {(HSL_PAIR_CODES * HSL_PREC_CODE_W) {1'b0}};
            last_record_q  <= {GA{1'b0}};
            searched_q     <= 1'b0;
            if (overflow_q || flt_full_q) begin
              result_valid_q <= 1'b1;
              state_q        <= ST_RESULT;
            end else begin
              limit_start_q <= 1'b1;
              state_q       <= ST_GAP;
            end
          end
        end
        ST_GAP: begin
          if (limit_done) begin
            if (gap_fail) begin
              result_valid_q <= 1'b1;
              state_q        <= ST_RESULT;
            end else begin
              state_q <= ST_PROBE;
            end
          end
        end

        // BUBBLE LOOKUP AND LISTED ALLELES
        ST_PROBE: begin
          state_q <= ST_PROBE_WAIT;
        end
        ST_PROBE_WAIT: begin
          if (bubble_lookup_done) begin
            bubble_q    <= bubble_found;
            first_row_q <= bubble_found ? bubble_first_row : {HSL_ROW_ID_W{1'b0}};
            state_q     <= bubble_found ? ST_BUBBLE : ST_SEARCH;
          end
        end
        ST_BUBBLE: begin
          if (bubble_list_done) begin
            result_valid_q <= 1'b1;
            state_q        <= ST_RESULT;
          end else if (bubble_record_valid) begin
            record_vertices_q <= bubble_record_vertices;
            record_reverse_q  <= 1'b0;
            record_return_q   <= ST_BUBBLE;
            state_q           <= ST_RECORD;
          end
        end

        // SHORTEST-K SEARCH
        ST_SEARCH: begin
          searched_q <= 1'b1;
          state_q    <= ST_SEARCH_WAIT;
        end
        ST_SEARCH_WAIT: begin
          if (search_done) begin
            result_valid_q <= 1'b1;
            state_q        <= ST_RESULT;
          end else if (search_path_valid) begin
            record_vertices_q <= search_path_vertices;
            record_reverse_q  <= 1'b1;
            record_return_q   <= ST_SEARCH_WAIT;
            state_q           <= ST_RECORD;
          end
        end

        // RECORD WRITE
        ST_RECORD: begin
          if (record_fits) begin
            record_start_q <= 1'b1;
            last_record_q  <= free_q;
            state_q        <= ST_RECORD_WAIT;
          end else begin
            // The IR half is full: the pair and the rest of the tile go without paths.
            overflow_q     <= 1'b1;
            stored_q       <= {HSL_PAIR_PATHS_W{1'b0}};
            truncated_q    <= 1'b0;
            bubble_q       <= 1'b0;
            first_row_q    <= {HSL_ROW_ID_W{1'b0}};
            first_record_q <= {GA{1'b0}};
            first_dist_q   <= {HSL_DIST_W{1'b0}};
            words_q        <= {(HSL_PAIR_CODES * HSL_PREC_CODE_W) {1'b0}};
            last_record_q  <= {GA{1'b0}};
            searched_q     <= 1'b0;
            result_valid_q <= 1'b1;
            state_q        <= ST_RESULT;
          end
        end
        ST_RECORD_WAIT: begin
          if (rec_done) begin
            free_q   <= free_q + record_words;
            stored_q <= stored_q + 6'd1;
            if (stored_q == {HSL_PAIR_PATHS_W{1'b0}}) begin
              first_dist_q <= rec_distance;
            end
            if (stored_q < LISTED) begin
              words_q[stored_q[1:0]*HSL_PREC_CODE_W+:HSL_PREC_CODE_W] <= record_code;
            end
            state_q <= record_return_q;
          end
        end

        // PAIR RESULT
        ST_RESULT: begin
          if (flt_gpf_pair_ready) begin
            result_valid_q <= 1'b0;
            pair_q         <= pair_q + 4'd1;
            state_q        <= ST_PAIR;
          end
        end

        ST_BOOT: begin
          state_q <= ST_IDLE;
        end

        // TILE DONE
        default: begin
          chains_open_q <= 1'b0;
          if (seq_gpf_done_ready) begin
            state_q <= ST_IDLE;
          end
        end
      endcase

      if (chains_open_q && flt_gpf_overflow) begin
        flt_full_q <= 1'b1;
      end
    end
  end

  // History entry of chain b, written once its pairs are done because with
  // eight predecessors the oldest one sits in the slot b will take.
  always @(posedge clk) begin
    if ((state_q == ST_PAIR) && (pair_q == pairs_q)) begin
      hist_index_q[hist_head_q]  <= b_index_q;
      hist_vertex_q[hist_head_q] <= b_vertex_q;
      hist_q_end_q[hist_head_q]  <= b_q_end_q;
      hist_r_end_q[hist_head_q]  <= b_r_end_q;
    end
  end

  // PATH BUFFER FILL
  assign path_we = bubble_path_we || search_path_we;
  assign path_index = bubble_path_we ? bubble_path_index : search_path_index;
  assign path_vertex = bubble_path_we ? bubble_path_vertex : search_path_vertex;

  // GAP RULE AND THRESHOLD
  hsl_gpf_limit u_limit (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (limit_start_q),
      .q_start_b(b_q_start_q),
      .q_end_a  (a_q_end_q),
      .max_gap  (max_gap_q),
      .factor   (factor_q),
      .slack    (slack_q),
      .done     (limit_done),
      .gap_fail (gap_fail),
      .limit    (limit)
  );

  // ARC CACHE AND BUFFER PORT
  wire bubble_phase;

  assign bubble_phase = (state_q == ST_PROBE_WAIT) || (state_q == ST_BUBBLE);
  assign main_cache_valid = (state_q == ST_HEADER) || (state_q == ST_INDEX_HEADER);
  assign main_cache_addr = (state_q == ST_INDEX_HEADER) ? topo_base_q + 16'd1 : topo_base_q;

  hsl_gpf_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .invalidate     (seq_gpf_swap),
      .main_valid     (main_cache_valid),
      .main_addr      (main_cache_addr),
      .main_ready     (main_cache_ready),
      .bubble_phase   (bubble_phase),
      .bubble_valid   (bubble_cache_valid),
      .bubble_addr    (bubble_cache_addr),
      .bubble_ready   (bubble_cache_ready),
      .search_valid   (search_cache_valid),
      .search_addr    (search_cache_addr),
      .search_ready   (search_cache_ready),
      .rec_busy       (rec_busy),
      .rec_valid      (rec_cache_valid),
      .rec_addr       (rec_cache_addr),
      .rec_ready      (rec_cache_ready),
      .hint_flush     (hint_flush),
      .hint_valid     (hint_valid),
      .hint_first     (hint_first),
      .hint_second    (hint_second),
      .pair_hint_valid(limit_start_q),
      .pair_hint_addr (index_base_q + {4'd0, a_vertex_q[15:4]}),
      .vertex_base    (vertex_base_q),
      .edge_base      (edge_base_q),
      .resp_valid     (cache_resp_valid),
      .resp_data      (cache_resp_data),
      .rec_glb_req    (rec_glb_req),
      .rec_glb_addr   (rec_glb_addr),
      .rec_glb_wdata  (rec_glb_wdata),
      .rec_glb_gnt    (rec_glb_gnt),
      .chain_valid    ((state_q == ST_CHAIN) && chain_ready),
      .chain_addr     (chain_base_q + {3'd0, next_chain_q}),
      .chain_gnt      (chain_read_gnt),
      .chain_rvalid   (chain_read_valid),
      .cache_glb_req  (cache_glb_req),
      .glb_req        (glb_req),
      .glb_we         (glb_we),
      .glb_addr       (glb_addr),
      .glb_wdata      (glb_wdata),
      .glb_gnt        (glb_gnt),
      .glb_rvalid     (glb_rvalid),
      .glb_rdata      (glb_rdata)
  );

  // BUBBLE LOOKUP
  hsl_gpf_bubble u_bubble (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (state_q == ST_PROBE),
      .abort           (bubble_abort),
      .entry_vertex    (a_vertex_q),
      .exit_vertex     (b_vertex_q),
      .topo_base       (topo_base_q),
      .bubble_base     (bubble_base_q),
      .index_base      (index_base_q),
      .paths_offset    (paths_offset_q),
      .lookup_done     (bubble_lookup_done),
      .found           (bubble_found),
      .first_row       (bubble_first_row),
      .record_valid    (bubble_record_valid),
      .record_vertices (bubble_record_vertices),
      .rank            (bubble_rank),
      .record_taken    (bubble_record_taken),
      .list_done       (bubble_list_done),
      .path_we         (bubble_path_we),
      .path_index      (bubble_path_index),
      .path_vertex     (bubble_path_vertex),
      .cache_req_valid (bubble_cache_valid),
      .cache_req_ready (bubble_cache_ready),
      .cache_req_addr  (bubble_cache_addr),
      .cache_resp_valid(cache_resp_valid),
      .cache_resp_data (cache_resp_data)
  );

  assign bubble_record_taken = (state_q == ST_RECORD_WAIT) && rec_done && bubble_q;
  assign bubble_abort = (state_q == ST_RECORD) && !record_fits && bubble_q;


  // PATH RECORDS
  hsl_gpf_rec u_rec (
      .clk             (clk),
      .rst_n           (rst_n),
      .path_we         (path_we),
      .path_index      (path_index),
      .path_vertex     (path_vertex),
      .start           (record_start_q),
      .reverse         (record_reverse_q),
      .vertices        (record_vertices_q),
      .record_addr     (free_q),
      .vertex_base     (vertex_base_q),
      .r_end_a         (a_r_end_q),
      .r_start_b       (b_r_start_q),
      .rank            (bubble_q ? bubble_rank : search_found - 5'd1),
      .record_index    (stored_q),
      .chain_a         (a_index_q),
      .chain_b         (b_index_q),
      .truncated       (pair_truncated),
      .busy            (rec_busy),
      .done            (rec_done),
      .distance        (rec_distance),
      .cache_req_valid (rec_cache_valid),
      .cache_req_ready (rec_cache_ready),
      .cache_req_addr  (rec_cache_addr),
      .cache_resp_valid(cache_resp_valid),
      .cache_resp_data (cache_resp_data),
      .glb_req         (rec_glb_req),
      .glb_addr        (rec_glb_addr),
      .glb_wdata       (rec_glb_wdata),
      .glb_gnt         (rec_glb_gnt)
  );

  // SEARCH ENGINE
  assign search_start = (state_q == ST_SEARCH);
  assign search_path_taken = (state_q == ST_RECORD_WAIT) && rec_done && !bubble_q;
  assign search_abort = (state_q == ST_RECORD) && !record_fits && !bubble_q;

  hsl_gpf_search #(
      .DIST_VERTICES(DIST_VERTICES)
  ) u_search (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (search_start),
      .abort           (search_abort),
      .source          (a_vertex_q),
      .source_end      (a_r_end_q),
      .target          (b_vertex_q),
      .target_start    (b_r_start_q),
      .limit           (limit),
      .k               (k_q),
      .vertex_base     (vertex_base_q),
      .edge_base       (edge_base_q),
      .done            (search_done),
      .truncated       (search_truncated),
      .found           (search_found),
      .path_valid      (search_path_valid),
      .path_vertices   (search_path_vertices),
      .path_taken      (search_path_taken),
      .path_we         (search_path_we),
      .path_index      (search_path_index),
      .path_vertex     (search_path_vertex),
      .cache_req_valid (search_cache_valid),
      .cache_req_ready (search_cache_ready),
      .cache_req_addr  (search_cache_addr),
      .cache_resp_valid(cache_resp_valid),
      .cache_resp_data (cache_resp_data),
      .hint_flush      (hint_flush),
      .hint_valid      (hint_valid),
      .hint_first      (hint_first),
      .hint_second     (hint_second),
      .heap_occupancy  (gpf_prf_heap_occ),
      .heap_full       (gpf_prf_heap_full)
  );

  // OUTPUTS
  assign gpf_seq_cmd_ready = (state_q == ST_IDLE);
  assign gpf_seq_done_valid = (state_q == ST_DONE);
  assign gpf_flt_pair_valid = result_valid_q;
  assign gpf_flt_overflow = overflow_q;
  assign gpf_flt_pair = {
    (stored_q > LISTED) ? last_record_q : {GA{1'b0}},
    words_q,
    b_q_start_q,
    a_q_end_q,
    first_dist_q,
    first_record_q,
    first_row_q,
    bubble_q,
    pair_truncated,
    stored_q,
    a_index_q,
    b_index_q
  };

endmodule

// One feeder lane: gathers packed bases from the global buffer into sequence-buffer words.
module hsl_seq_feed_lane #(
    parameter integer TAG_W = 17
) (
    clk,
    rst_n,
    cmd_valid,
    cmd_ready,
    cmd_topo,
    cmd_use_path,
    cmd_path_addr,
    cmd_area_base,
    cmd_start,
    cmd_length,
    cmd_tag,
    topo_base,
    topo_clear,
    glb_req,
    glb_we,
    glb_addr,
    glb_wdata,
    glb_gnt,
    glb_rvalid,
    glb_rdata,
    out_valid,
    out_ready,
    out_addr,
    out_data,
    out_write,
    out_last,
    out_tag
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  // COMMAND
  input wire cmd_valid;
  output wire cmd_ready;
  input wire cmd_topo;  // area is the topology sequence area
  input wire cmd_use_path;
  input wire [HSL_GLB_ADDR_W-1:0] cmd_path_addr;
  input wire [HSL_GLB_ADDR_W-1:0] cmd_area_base;
  input wire [HSL_QPOS_W-1:0] cmd_start;
  input wire [HSL_ITEM_LEN_W-1:0] cmd_length;
  input wire [TAG_W-1:0] cmd_tag;  // rows and slot of the item
  input wire [HSL_GLB_ADDR_W-1:0] topo_base;
  input wire topo_clear;

  // GLOBAL BUFFER PORT
  output wire glb_req;
  output wire glb_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  // SEQUENCE BUFFER WORDS
  output wire out_valid;
  input wire out_ready;
  output wire [HSL_SBUF_ADDR_W-1:0] out_addr;
  output wire [HSL_DATA_W-1:0] out_data;
  output wire out_write;  // clear on the bare end mark of an item
  output wire out_last;
  output wire [TAG_W-1:0] out_tag;

  localparam integer BASE_OFF_W = 7;
  localparam integer COUNT_W = 8;
  localparam integer TOTAL_W = 12;
  localparam integer LAT = HSL_GLB_RD_LAT;
  // Room for every read that can be in flight, with the request, the align
  // stage and a spare for the registered ready of the queue.
  localparam integer FIFO_DEPTH = LAT + 6;
  localparam integer FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam integer OUT_W = TAG_W + 2 + 4 + HSL_DATA_W;
  localparam integer ENTRY_IDX_W = 9;
  localparam [TOTAL_W-1:0] MAX_BASES = HSL_ITEM_MAX_BASES[TOTAL_W-1:0];
  localparam [COUNT_W-1:0] WORD_BASES = 8'd128;
  localparam [4:0] CREDIT_LIMIT = FIFO_DEPTH[4:0] - 5'd1;
  localparam integer PIPE_W = 2 + 7 + 8;  // kind, offset and count of a read

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PREFIX = 3'd1;
  localparam [2:0] ST_ENTRY = 3'd3;
  localparam [2:0] ST_DATA = 3'd4;
  localparam [2:0] ST_FLUSH = 3'd5;

  // READ KINDS
  localparam [1:0] RD_HEADER = 2'd0;
  localparam [1:0] RD_RECORD = 2'd1;
  localparam [1:0] RD_ENTRY = 2'd2;
  localparam [1:0] RD_DATA = 2'd3;

  reg  [               2:0] state_q;
  reg                       use_path_q;
  reg                       topo_q;
  reg  [HSL_GLB_ADDR_W-1:0] path_addr_q;
  reg  [HSL_GLB_ADDR_W-1:0] area_q;
  // Bases past the 16-bit word address of a half cannot occur, so the top
  // bits of a start position are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [    HSL_QPOS_W-1:0] start_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       TOTAL_W-1:0] total_q;
  reg  [   ENTRY_IDX_W-1:0] entries_q;
  reg  [   ENTRY_IDX_W-1:0] entry_q;
  reg  [    HSL_DATA_W-1:0] entry_word_q;
  reg                       cache_valid_q;
  reg  [         TAG_W-1:0] tag_q;
  reg  [HSL_GLB_ADDR_W-1:0] cache_words_q;

  // read port
  reg                       req_q;
  reg  [HSL_GLB_ADDR_W-1:0] addr_q;
  reg  [               1:0] kind_q;
  reg                       need_record_q;
  reg                       need_entry_q;
  reg                       header_stale_q;

  // reads in flight, stage LAT-1 returns in this cycle
  reg  [           LAT-1:0] rd_valid_q;
  reg  [    LAT*PIPE_W-1:0] rd_info_q;

  // current stretch
  reg                       stretch_q;
  reg  [HSL_GLB_ADDR_W-1:0] cur_addr_q;
  reg  [    BASE_OFF_W-1:0] cur_off_q;
  reg  [       TOTAL_W-1:0] cur_left_q;

  // accumulator
  reg                       align_valid_q;
  reg  [    HSL_DATA_W-1:0] align_q;
  reg  [       COUNT_W-1:0] align_count_q;
  reg  [    HSL_DATA_W-1:0] acc_q;
  reg  [       COUNT_W-1:0] fill_q;
  reg  [               3:0] word_q;

  wire                      read_fire;
  wire                      rdata_here;
  wire [               1:0] rd_kind;
  wire [    BASE_OFF_W-1:0] rd_off;
  wire [       COUNT_W-1:0] rd_count;
  wire [               2:0] data_in_flight;
  wire                      reads_idle;
  wire [       COUNT_W-1:0] step_room;
  wire [       COUNT_W-1:0] step_count;
  wire [  FIFO_COUNT_W-1:0] fifo_count;
  wire [               2:0] tokens;
  wire                      credit;
  wire                      credit_more;
  wire                      push;
  wire [    HSL_DATA_W-1:0] push_data;
  wire                      fifo_in_ready;
  wire                      pipe_empty;

  assign read_fire = req_q && glb_gnt;
  assign rdata_here = glb_rvalid && rd_valid_q[LAT-1];
  assign rd_kind = rd_info_q[(LAT-1)*PIPE_W+15+:2];
  assign rd_off = rd_info_q[(LAT-1)*PIPE_W+8+:BASE_OFF_W];
  assign rd_count = rd_info_q[(LAT-1)*PIPE_W+:COUNT_W];
  assign reads_idle = (rd_valid_q == {LAT{1'b0}});
  assign step_room = WORD_BASES - {1'b0, cur_off_q};
  assign step_count = (cur_left_q < {4'd0, step_room}) ? cur_left_q[COUNT_W-1:0] : step_room;

  // DATA READS IN FLIGHT
  reg [2:0] data_count;
  integer stage;

  always @(*) begin
    data_count = 3'd0;
    for (stage = 0; stage < LAT; stage = stage + 1) begin
      if (rd_valid_q[stage] && (rd_info_q[stage*PIPE_W+15+:2] == RD_DATA)) begin
        data_count = data_count + 3'd1;
      end
    end
  end

  assign data_in_flight = data_count;
  assign tokens = {2'd0, req_q && (kind_q == RD_DATA)} + data_in_flight + {2'd0, align_valid_q};
  assign credit = ({{(5 - FIFO_COUNT_W) {1'b0}}, fifo_count} + {2'd0, tokens}) < CREDIT_LIMIT;
  assign credit_more = ({{(5 - FIFO_COUNT_W) {1'b0}}, fifo_count} + {2'd0, tokens} + 5'd1) <
      CREDIT_LIMIT;
  assign pipe_empty = !req_q && reads_idle && !align_valid_q;

  // FIELDS OF THE ARRIVING WORD
  // Only the sequence offset of the bin header and the sequence stretch of a
  // path entry are needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    HSL_PENT_W-1:0] entry;
  wire [    HSL_QPOS_W-1:0] entry_start;
  wire [              31:0] header_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HSL_GLB_ADDR_W-1:0] header_words;
  wire [   ENTRY_IDX_W-1:0] record_entries;
  wire [       TOTAL_W-1:0] entry_length;
  wire [              15:0] entry_length_full;

  assign header_offset = glb_rdata[HSL_BH_SEQ_OFF_LSB+:HSL_BH_FIELD_W];
  assign header_words = header_offset[HSL_BEAT_SHIFT+:HSL_GLB_ADDR_W];
  assign record_entries = glb_rdata[HSL_PREC_VERTICES_LSB+:ENTRY_IDX_W];
  assign entry = entry_word_q[entry_q[1:0]*HSL_PENT_W+:HSL_PENT_W];
  assign entry_start = {{(HSL_QPOS_W - 24) {1'b0}}, entry[HSL_PENT_SEQ_BASE_LSB+:24]};
  assign entry_length_full = entry[HSL_PENT_SEQ_LEN_LSB+:16];
  assign entry_length = (entry_length_full > {4'd0, total_q}) ? total_q :
      entry_length_full[TOTAL_W-1:0];

  // CONTROL
  wire [TOTAL_W-1:0] cmd_total;
  wire [HSL_GLB_ADDR_W-1:0] area_base_now;
  wire stretch_end;

  assign cmd_total = (cmd_length > {{(HSL_ITEM_LEN_W - TOTAL_W) {1'b0}}, MAX_BASES}) ? MAX_BASES :
      cmd_length[TOTAL_W-1:0];
  assign area_base_now = topo_q ? (topo_base + cache_words_q) : area_q;
  assign stretch_end = stretch_q && (cur_left_q == {TOTAL_W{1'b0}});
  assign cmd_ready = (state_q == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      use_path_q     <= 1'b0;
      topo_q         <= 1'b0;
      path_addr_q    <= {HSL_GLB_ADDR_W{1'b0}};
      area_q         <= {HSL_GLB_ADDR_W{1'b0}};
      start_q        <= {HSL_QPOS_W{1'b0}};
      total_q        <= {TOTAL_W{1'b0}};
      entries_q      <= {ENTRY_IDX_W{1'b0}};
      entry_q        <= {ENTRY_IDX_W{1'b0}};
      entry_word_q   <= {HSL_DATA_W{1'b0}};
      cache_valid_q  <= 1'b0;
      cache_words_q  <= {HSL_GLB_ADDR_W{1'b0}};
      tag_q          <= {TAG_W{1'b0}};
      req_q          <= 1'b0;
      addr_q         <= {HSL_GLB_ADDR_W{1'b0}};
      kind_q         <= RD_DATA;
      need_record_q  <= 1'b0;
      need_entry_q   <= 1'b0;
      header_stale_q <= 1'b0;
      rd_valid_q     <= {LAT{1'b0}};
      rd_info_q      <= {(LAT * PIPE_W) {1'b0}};
      stretch_q      <= 1'b0;
      cur_addr_q     <= {HSL_GLB_ADDR_W{1'b0}};
      cur_off_q      <= {BASE_OFF_W{1'b0}};
      cur_left_q     <= {TOTAL_W{1'b0}};
    end else begin
      // read tracking
      // Every granted read returns LAT cycles later and nothing stops it, so
      // each one is followed through a shift register in grant order.
      rd_valid_q <= {rd_valid_q[LAT-2:0], read_fire};
      rd_info_q  <= {rd_info_q[(LAT-1)*PIPE_W-1:0], kind_q, cur_off_q, step_count};
      if (read_fire) begin
        req_q <= 1'b0;
      end

      case (state_q)
        ST_IDLE: begin
          if (cmd_valid) begin
            use_path_q <= cmd_use_path;
            topo_q <= cmd_topo;
            path_addr_q <= cmd_path_addr;
            area_q <= cmd_area_base;
            start_q <= cmd_start;
            total_q <= cmd_total;
            tag_q <= cmd_tag;
            entry_q <= {ENTRY_IDX_W{1'b0}};
            header_stale_q <= 1'b0;
            if (cmd_total == {TOTAL_W{1'b0}}) begin
              state_q <= ST_FLUSH;
            end else if (cmd_topo && !cache_valid_q) begin
              req_q <= 1'b1;
              addr_q <= topo_base;
              kind_q <= RD_HEADER;
              need_record_q <= cmd_use_path;
              need_entry_q <= cmd_use_path;
              state_q <= ST_PREFIX;
            end else if (cmd_use_path) begin
              req_q <= 1'b1;
              addr_q <= cmd_path_addr;
              kind_q <= RD_RECORD;
              need_entry_q <= 1'b1;
              state_q <= ST_PREFIX;
            end else begin
              state_q <= ST_DATA;
            end
          end
        end

        // The header, the record and the first entry word have independent
        // addresses, so they are read back to back, each one asked for in
        // the grant cycle of the one before.
        ST_PREFIX: begin
          if (read_fire) begin
            if (need_record_q) begin
              req_q <= 1'b1;
              addr_q <= path_addr_q;
              kind_q <= RD_RECORD;
              need_record_q <= 1'b0;
            end else if (need_entry_q) begin
              req_q <= 1'b1;
              addr_q <= path_addr_q + 1'b1;
              kind_q <= RD_ENTRY;
              need_entry_q <= 1'b0;
            end
          end

          if (rdata_here) begin
            case (rd_kind)
              RD_HEADER: begin
                cache_valid_q <= !header_stale_q;
                cache_words_q <= header_words;
              end
              RD_RECORD: begin
                entries_q <= record_entries;
              end
              default: begin
                entry_word_q <= glb_rdata;
              end
            endcase
          end

          if (!req_q && reads_idle) begin
            if (use_path_q && (entries_q == {ENTRY_IDX_W{1'b0}})) begin
              state_q <= ST_FLUSH;
            end else begin
              state_q <= ST_DATA;
            end
          end
        end

        ST_ENTRY: begin
          if (rdata_here && (rd_kind == RD_ENTRY)) begin
            entry_word_q <= glb_rdata;
            state_q      <= ST_DATA;
          end
        end

        ST_DATA: begin
          // open the next stretch
          if (!stretch_q) begin
            stretch_q <= 1'b1;
            if (use_path_q) begin
              cur_addr_q <= area_base_now + entry_start[BASE_OFF_W+:HSL_GLB_ADDR_W];
              cur_off_q <= entry_start[BASE_OFF_W-1:0];
              cur_left_q <= entry_length;
              total_q <= total_q - entry_length;
            end else begin
              cur_addr_q <= area_base_now + start_q[BASE_OFF_W+:HSL_GLB_ADDR_W];
              cur_off_q <= start_q[BASE_OFF_W-1:0];
              cur_left_q <= total_q;
              total_q <= {TOTAL_W{1'b0}};
            end
          end else if (!req_q && !stretch_end && credit) begin
            req_q  <= 1'b1;
            addr_q <= cur_addr_q;
            kind_q <= RD_DATA;
          end else if (stretch_end && !req_q) begin
            stretch_q <= 1'b0;
            if (use_path_q && (total_q != {TOTAL_W{1'b0}}) && (entry_q + 1'b1 < entries_q)) begin
              entry_q <= entry_q + 1'b1;
              if (entry_q[1:0] == 2'd3) begin
                req_q <= 1'b1;
                addr_q  <= path_addr_q + 1'b1 + {{(HSL_GLB_ADDR_W - ENTRY_IDX_W + 2) {1'b0}},
                                                 entry_q[ENTRY_IDX_W-1:2]} + 1'b1;
                kind_q <= RD_ENTRY;
                state_q <= ST_ENTRY;
              end
            end else begin
              state_q <= ST_FLUSH;
            end
          end
          // The next word of the stretch is requested in the grant cycle of
          // this one, so a lane reads one word per cycle.
          if (read_fire && (kind_q == RD_DATA)) begin
            cur_addr_q <= cur_addr_q + 1'b1;
            cur_off_q  <= {BASE_OFF_W{1'b0}};
            cur_left_q <= cur_left_q - {{(TOTAL_W - COUNT_W) {1'b0}}, step_count};
            if ((cur_left_q != {{(TOTAL_W - COUNT_W) {1'b0}}, step_count}) && credit_more) begin
              req_q  <= 1'b1;
              addr_q <= cur_addr_q + 1'b1;
            end
          end
        end

        // The item ends with its last, partly filled word or a bare end
        // mark, and the next item may start while its words are still queued.
        ST_FLUSH: begin
          if (pipe_empty && fifo_in_ready) begin
            state_q <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase

      // A header read granted before a clear belongs to the old half.
      if (topo_clear) begin
        cache_valid_q  <= 1'b0;
        header_stale_q <= 1'b1;
      end
    end
  end

  // ALIGN STAGE
  wire [HSL_DATA_W-1:0] shifted;
  wire [HSL_DATA_W-1:0] keep_mask;

  assign shifted = glb_rdata >> {rd_off, 1'b0};
  assign keep_mask = (rd_count[7]) ? {HSL_DATA_W{1'b1}} :
      ~({HSL_DATA_W{1'b1}} << {rd_count[6:0], 1'b0});

  // ACCUMULATE STAGE
  wire [2*HSL_DATA_W-1:0] combined;
  wire [     COUNT_W-1:0] fill_next;
  wire                    emit;
  wire                    flush_emit;

  assign combined = {{HSL_DATA_W{1'b0}}, acc_q} |
      ({{HSL_DATA_W{1'b0}}, align_q} << {fill_q[6:0], 1'b0});
  assign fill_next = fill_q + align_count_q;
  assign emit = align_valid_q && fill_next[7];
  assign flush_emit = (state_q == ST_FLUSH) && pipe_empty && fifo_in_ready;
  assign push = emit || flush_emit;
  assign push_data = emit ? combined[HSL_DATA_W-1:0] : acc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid_q <= 1'b0;
      align_count_q <= {COUNT_W{1'b0}};
      fill_q        <= {COUNT_W{1'b0}};
      word_q        <= 4'd0;
    end else begin
      align_valid_q <= rdata_here && (rd_kind == RD_DATA);
      if (rdata_here) begin
        align_count_q <= rd_count;
      end

      if (align_valid_q) begin
        fill_q <= {1'b0, fill_next[6:0]};
      end else if (flush_emit) begin
        fill_q <= {COUNT_W{1'b0}};
      end

      if (push) begin
        word_q <= word_q + 4'd1;
      end
      if ((state_q == ST_IDLE) && cmd_valid) begin
        word_q <= 4'd0;
        fill_q <= {COUNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rdata_here) begin
      align_q <= shifted & keep_mask;
    end
    if (align_valid_q) begin
      acc_q <= emit ? combined[2*HSL_DATA_W-1:HSL_DATA_W] : combined[HSL_DATA_W-1:0];
    end else if (flush_emit || ((state_q == ST_IDLE) && cmd_valid)) begin
      acc_q <= {HSL_DATA_W{1'b0}};
    end
  end

  // OUTPUT QUEUE
  wire [OUT_W-1:0] fifo_out;

  hsl_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(fifo_in_ready),
      .in_data({tag_q, flush_emit, !flush_emit || (fill_q != {COUNT_W{1'b0}}), word_q, push_data}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(fifo_out),
      .count(fifo_count)
  );

  assign out_data  = fifo_out[HSL_DATA_W-1:0];
  assign out_addr  = fifo_out[HSL_DATA_W+:4];
  assign out_write = fifo_out[HSL_DATA_W+4];
  assign out_last  = fifo_out[HSL_DATA_W+5];
  assign out_tag   = fifo_out[HSL_DATA_W+6+:TAG_W];

  assign glb_req   = req_q;
  assign glb_we    = 1'b0;
  assign glb_addr  = addr_q;
  assign glb_wdata = {HSL_DATA_W{1'b0}};

endmodule

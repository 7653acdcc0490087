// One feeder lane: fetches, walks and merges packed bases from the global buffer into sequence-buffer words.
module hsl_seq_feed_lane #(
    parameter integer TAG_W = 17,
    parameter integer STORE = 1,   // keep a word store
    parameter integer AHEAD = 1    // take commands ahead of the walk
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

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer LAT = HSL_GLB_RD_LAT;
  localparam integer BASE_OFF_W = 7;
  localparam integer COUNT_W = 8;
  localparam integer TOTAL_W = 12;
  localparam integer ENTRY_IDX_W = 9;
  localparam integer QUEUE_DEPTH = 2;  // feeds fetched ahead of the walk
  localparam integer FIFO_DEPTH = LAT + 6;
  localparam integer FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam integer FLIGHT_W = FIFO_COUNT_W;
  localparam integer STORE_WORDS = 4;
  localparam integer STORE_IDX_W = 2;
  localparam integer OUT_W = TAG_W + 2 + HSL_SBUF_ADDR_W + HSL_DATA_W;
  localparam integer INFO_W = 3 + 2 * GA + HSL_QPOS_W + TOTAL_W + TAG_W;
  localparam [TOTAL_W-1:0] MAX_BASES = HSL_ITEM_MAX_BASES[TOTAL_W-1:0];
  localparam [COUNT_W-1:0] WORD_BASES = 8'd128;
  localparam [FIFO_COUNT_W:0] CREDIT_LIMIT = FIFO_DEPTH[FIFO_COUNT_W:0] - 1'b1;

  // READ KINDS, IN PRIORITY ORDER
  localparam [1:0] RD_HEADER = 2'd0;
  localparam [1:0] RD_ENTRY = 2'd1;  // further entry word, to the walk
  localparam [1:0] RD_FETCH = 2'd2;  // first entry word, to the word queue
  localparam [1:0] RD_DATA = 2'd3;

  integer stage;
  integer n;

  // COMMAND QUEUE
  // Every command is queued. A path command also asks for its first entry
  // word, which returns into the word queue in command order.
  wire [TOTAL_W-1:0] cmd_total;
  wire cmd_word;
  wire cmd_fire;
  wire info_in_ready;
  wire info_valid;
  wire info_pop;
  wire [INFO_W-1:0] info;
  // The queues always have room by construction, which the lane checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire word_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire word_valid;
  wire [HSL_DATA_W-1:0] word_head;
  wire word_push;
  reg fetch_need_q;
  reg [GA-1:0] fetch_addr_q;
  wire info_topo;
  wire info_use_path;
  wire info_word;
  wire [GA-1:0] info_path_addr;
  wire [GA-1:0] info_area;
  wire [HSL_QPOS_W-1:0] info_start;
  wire [TOTAL_W-1:0] info_total;
  wire [TAG_W-1:0] info_tag;

  assign cmd_total = (cmd_length > {{(HSL_ITEM_LEN_W - TOTAL_W) {1'b0}}, MAX_BASES}) ? MAX_BASES :
      cmd_length[TOTAL_W-1:0];
  assign cmd_word = cmd_use_path && (cmd_total != {TOTAL_W{1'b0}});
  assign cmd_fire = cmd_valid && cmd_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  hsl_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_info_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_fire),
      .in_ready(info_in_ready),
      .in_data({
        cmd_topo,
        cmd_use_path,
        cmd_word,
        cmd_path_addr,
        cmd_area_base,
        cmd_start,
        cmd_total,
        cmd_tag
      }),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data(info),
      .count()
  );

  hsl_fifo #(
      .WIDTH(HSL_DATA_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_push),
      .in_ready (word_in_ready),
      .in_data  (glb_rdata),
      .out_valid(word_valid),
      .out_ready(info_pop && info_word),
      .out_data (word_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {info_topo, info_use_path, info_word, info_path_addr, info_area, info_start, info_total,
          info_tag} = info;

  // READ PORT
  // A request once shown is held with its kind until granted.

  reg hold_q;
  reg [1:0] hold_src_q;
  reg header_valid_q;
  reg header_flight_q;
  reg header_stale_q;
  reg [GA-1:0] header_words_q;
  reg walk_entry_need_q;
  reg [GA-1:0] walk_entry_addr_q;
  wire header_need;
  wire data_want;
  wire [3:0] want;
  reg [1:0] src;
  wire grant;
  wire grant_header;
  wire grant_entry;
  wire grant_fetch;
  wire grant_data;

  assign want = {data_want, fetch_need_q, walk_entry_need_q, header_need};

  always @(*) begin
    if (hold_q) begin
      src = hold_src_q;
    end else if (want[RD_HEADER]) begin
      src = RD_HEADER;
    end else if (want[RD_ENTRY]) begin
      src = RD_ENTRY;
    end else if (want[RD_FETCH]) begin
      src = RD_FETCH;
    end else begin
      src = RD_DATA;
    end
  end

  assign glb_req = hold_q || (want != 4'd0);
  assign grant = glb_req && glb_gnt;
  assign grant_header = grant && (src == RD_HEADER);
  assign grant_entry = grant && (src == RD_ENTRY);
  assign grant_fetch = grant && (src == RD_FETCH);
  assign grant_data = grant && (src == RD_DATA);

  // READS AND SLOTS IN FLIGHT
  // A granted read returns LAT cycles later and nothing stops it. Each slot
  // of the walk travels beside the reads, so a slot that takes its word from
  // the store reaches the merge after every read granted before it.
  reg [LAT-1:0] rd_valid_q;
  reg [1:0] rd_kind_q[0:LAT-1];
  reg [LAT-1:0] sl_valid_q;
  reg [LAT-1:0] sl_end_q;
  reg [LAT-1:0] sl_hit_q;
  reg [STORE_IDX_W-1:0] sl_index_q[0:LAT-1];
  reg [BASE_OFF_W-1:0] sl_off_q[0:LAT-1];
  reg [COUNT_W-1:0] sl_count_q[0:LAT-1];
  reg [TAG_W-1:0] sl_tag_q[0:LAT-1];

  wire rdata_here;
  wire [1:0] rd_kind;
  wire slot_here;

  assign rdata_here = rd_valid_q[LAT-1] && glb_rvalid;
  assign rd_kind = rd_kind_q[LAT-1];
  assign slot_here = sl_valid_q[LAT-1];
  assign word_push = rdata_here && (rd_kind == RD_FETCH);

  // WORD STORE
  reg [STORE_WORDS-1:0] store_valid_q;
  reg [GA-1:0] store_addr_q[0:STORE_WORDS-1];
  reg [HSL_DATA_W-1:0] store_data_q[0:STORE_WORDS-1];
  reg [STORE_IDX_W-1:0] alloc_q;

  // SLOT REGISTER
  reg slot_valid_q;
  reg slot_end_q;
  reg slot_hit_q;
  reg [STORE_IDX_W-1:0] slot_index_q;
  reg [GA-1:0] slot_addr_q;
  reg [BASE_OFF_W-1:0] slot_off_q;
  reg [COUNT_W-1:0] slot_count_q;
  reg [TAG_W-1:0] slot_tag_q;
  reg [FLIGHT_W-1:0] flight_q;
  reg align_valid_q;
  reg align_end_q;
  wire [FIFO_COUNT_W-1:0] fifo_count;
  wire credit;
  wire slot_read;
  wire slot_take;
  wire slot_free;

  assign credit = ({1'b0, fifo_count} + {1'b0, flight_q}) < CREDIT_LIMIT;
  assign slot_read = slot_valid_q && !slot_end_q && !slot_hit_q;
  assign data_want = slot_read && credit;
  assign slot_take = slot_valid_q && (slot_read ? grant_data : credit);
  assign slot_free = !slot_valid_q || slot_take;

  // WALK
  reg walk_busy_q;
  reg walk_wait_q;
  reg walk_end_q;
  reg walk_fresh_q;
  reg walk_use_path_q;
  reg [GA-1:0] walk_base_q;
  reg [GA-1:0] walk_stretch_addr_q[0:3];  // first word of each entry of the entry word
  reg [GA-1:0] walk_path_addr_q;
  // Bases past the 16-bit word address of a half cannot occur, so the top
  // bits of a start position are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HSL_QPOS_W-1:0] walk_start_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TOTAL_W-1:0] walk_total_q;
  reg [ENTRY_IDX_W-1:0] walk_entry_q;
  reg [HSL_DATA_W-1:0] walk_word_q;
  reg [TAG_W-1:0] walk_tag_q;
  reg [GA-1:0] walk_addr_q;
  reg [BASE_OFF_W-1:0] walk_off_q;
  reg [TOTAL_W-1:0] walk_left_q;

  // Only the sequence stretch of a path entry is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_PENT_W-1:0] entry;
  wire [HSL_QPOS_W-1:0] stretch_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] entry_length;
  wire [TOTAL_W-1:0] stretch_take;
  wire [GA-1:0] step_addr;
  wire [BASE_OFF_W-1:0] step_off;
  wire [TOTAL_W-1:0] step_left;
  wire [COUNT_W-1:0] step_room;
  wire [COUNT_W-1:0] step_count;
  wire step_stretch_end;
  wire [TOTAL_W-1:0] total_after;
  wire walk_go;
  wire walk_skip;
  wire walk_load;
  wire [ENTRY_IDX_W-1:0] entry_next;

  assign entry = walk_word_q[walk_entry_q[1:0]*HSL_PENT_W+:HSL_PENT_W];
  assign entry_length = entry[HSL_PENT_SEQ_LEN_LSB+:16];
  assign stretch_start = walk_use_path_q ?
      {{(HSL_QPOS_W - HSL_PENT_SEQ_BASE_W) {1'b0}}, entry[HSL_PENT_SEQ_BASE_LSB+:HSL_PENT_SEQ_BASE_W]} : walk_start_q;
  assign stretch_take = !walk_use_path_q ? walk_total_q :
      (entry_length > {4'd0, walk_total_q}) ? walk_total_q : entry_length[TOTAL_W-1:0];

  // The first word of every entry is added up when the entry word arrives,
  // which keeps an adder out of the store lookup.
  assign step_addr = walk_fresh_q ? walk_stretch_addr_q[walk_entry_q[1:0]] : walk_addr_q;
  assign step_off = walk_fresh_q ? stretch_start[BASE_OFF_W-1:0] : walk_off_q;
  assign step_left = walk_fresh_q ? stretch_take : walk_left_q;
  assign step_room = WORD_BASES - {1'b0, step_off};
  assign step_count = (step_left < {4'd0, step_room}) ? step_left[COUNT_W-1:0] : step_room;
  assign step_stretch_end = (step_left == {{(TOTAL_W - COUNT_W) {1'b0}}, step_count});
  assign total_after = walk_fresh_q ? walk_total_q - stretch_take : walk_total_q;
  assign entry_next = walk_entry_q + 1'b1;

  assign walk_go = walk_busy_q && !walk_wait_q && slot_free;
  assign walk_skip = walk_go && !walk_end_q && walk_fresh_q && (stretch_take == {TOTAL_W{1'b0}});
  assign walk_load = (!walk_busy_q || (walk_go && walk_end_q)) && info_valid && (!info_word || word_valid) &&
      (!info_topo || header_valid_q);
  assign info_pop = walk_load;

  // A lane that does not take commands ahead lets the scheduler hold a feed
  // until the walk is free, so that rows placed meanwhile join its group.
  assign cmd_ready = info_in_ready && !fetch_need_q &&
      ((AHEAD != 0) || (!info_valid && !walk_busy_q));
  assign header_need = info_valid && info_topo && !header_valid_q && !header_flight_q;

  // ENTRY ADDRESSES
  wire [GA-1:0] load_base;
  reg [GA-1:0] load_entry_addr[0:3];
  reg [GA-1:0] more_entry_addr[0:3];
  integer k;
  integer e;

  assign load_base = info_topo ? topo_base + header_words_q : info_area;

  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      load_entry_addr[k] = load_base + (info_use_path ?
          word_head[k*HSL_PENT_W+HSL_PENT_SEQ_BASE_LSB+BASE_OFF_W+:GA] :
          info_start[BASE_OFF_W+:GA]);
      more_entry_addr[k] = walk_base_q +
          glb_rdata[k*HSL_PENT_W+HSL_PENT_SEQ_BASE_LSB+BASE_OFF_W+:GA];
    end
  end

  // STORE LOOKUP
  // The slot ahead may still be waiting for its read, which will take the
  // entry at the allocation pointer, so that entry is looked up as holding
  // the slot's word.
  wire slot_alloc;
  reg [STORE_IDX_W-1:0] hit_index;
  reg hit_any;

  assign slot_alloc = slot_read;

  always @(*) begin
    hit_any   = 1'b0;
    hit_index = {STORE_IDX_W{1'b0}};
    for (n = 0; n < STORE_WORDS; n = n + 1) begin
      if (slot_alloc && (alloc_q == n[STORE_IDX_W-1:0])) begin
        if (slot_addr_q == step_addr) begin
          hit_any   = 1'b1;
          hit_index = n[STORE_IDX_W-1:0];
        end
      end else if (store_valid_q[n] && (store_addr_q[n] == step_addr)) begin
        hit_any   = 1'b1;
        hit_index = n[STORE_IDX_W-1:0];
      end
    end
    if (STORE == 0) begin
      hit_any = 1'b0;
    end
  end

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_need_q      <= 1'b0;
      fetch_addr_q      <= {GA{1'b0}};
      hold_q            <= 1'b0;
      hold_src_q        <= RD_HEADER;
      header_valid_q    <= 1'b0;
      header_flight_q   <= 1'b0;
      header_stale_q    <= 1'b0;
      header_words_q    <= {GA{1'b0}};
      walk_entry_need_q <= 1'b0;
      walk_entry_addr_q <= {GA{1'b0}};
      slot_valid_q      <= 1'b0;
      slot_end_q        <= 1'b0;
      slot_hit_q        <= 1'b0;
      slot_index_q      <= {STORE_IDX_W{1'b0}};
      slot_addr_q       <= {GA{1'b0}};
      slot_off_q        <= {BASE_OFF_W{1'b0}};
      slot_count_q      <= {COUNT_W{1'b0}};
      slot_tag_q        <= {TAG_W{1'b0}};
      flight_q          <= {FLIGHT_W{1'b0}};
      store_valid_q     <= {STORE_WORDS{1'b0}};
      alloc_q           <= {STORE_IDX_W{1'b0}};
      walk_busy_q       <= 1'b0;
      walk_wait_q       <= 1'b0;
      walk_end_q        <= 1'b0;
      walk_fresh_q      <= 1'b0;
      walk_use_path_q   <= 1'b0;
      walk_base_q       <= {GA{1'b0}};
      for (e = 0; e < 4; e = e + 1) begin
        walk_stretch_addr_q[e] <= {GA{1'b0}};
      end
      walk_path_addr_q <= {GA{1'b0}};
      walk_start_q     <= {HSL_QPOS_W{1'b0}};
      walk_total_q     <= {TOTAL_W{1'b0}};
      walk_entry_q     <= {ENTRY_IDX_W{1'b0}};
      walk_word_q      <= {HSL_DATA_W{1'b0}};
      walk_tag_q       <= {TAG_W{1'b0}};
      walk_addr_q      <= {GA{1'b0}};
      walk_off_q       <= {BASE_OFF_W{1'b0}};
      walk_left_q      <= {TOTAL_W{1'b0}};
    end else begin
      // fetch
      if (cmd_fire && cmd_word) begin
        fetch_need_q <= 1'b1;
        fetch_addr_q <= cmd_path_addr + 1'b1;
      end else if (grant_fetch) begin
        fetch_need_q <= 1'b0;
      end

      // port hold
      hold_q     <= glb_req && !glb_gnt;
      hold_src_q <= src;

      // bin header
      if (grant_header) begin
        header_flight_q <= 1'b1;
        header_stale_q  <= 1'b0;
      end
      if (rdata_here && (rd_kind == RD_HEADER)) begin
        header_flight_q <= 1'b0;
        header_valid_q  <= !header_stale_q;
        header_words_q  <= glb_rdata[HSL_BH_SEQ_OFF_LSB+HSL_BEAT_SHIFT+:GA];
      end
      // A header read granted before a clear belongs to the old half.
      if (topo_clear) begin
        header_valid_q <= 1'b0;
        header_stale_q <= 1'b1;
        store_valid_q  <= {STORE_WORDS{1'b0}};
      end

      // walk entry words
      if (grant_entry) begin
        walk_entry_need_q <= 1'b0;
      end
      if (rdata_here && (rd_kind == RD_ENTRY)) begin
        walk_word_q <= glb_rdata;
        walk_wait_q <= 1'b0;
        for (e = 0; e < 4; e = e + 1) begin
          walk_stretch_addr_q[e] <= more_entry_addr[e];
        end
      end

      // store allocation
      if (grant_data && !topo_clear) begin
        store_valid_q[alloc_q] <= 1'b1;
      end
      if (grant_data) begin
        alloc_q <= alloc_q + 1'b1;
      end

      // slots in flight up to the merge
      if (slot_take && !(align_valid_q || align_end_q)) begin
        flight_q <= flight_q + 1'b1;
      end else if (!slot_take && (align_valid_q || align_end_q)) begin
        flight_q <= flight_q - 1'b1;
      end

      // walk one step
      if (slot_take) begin
        slot_valid_q <= 1'b0;
      end
      if (walk_go) begin
        if (walk_end_q) begin
          slot_valid_q <= 1'b1;
          slot_end_q   <= 1'b1;
          slot_hit_q   <= 1'b0;
          slot_tag_q   <= walk_tag_q;
          walk_busy_q  <= 1'b0;
          walk_end_q   <= 1'b0;
        end else begin
          if (!walk_skip) begin
            slot_valid_q <= 1'b1;
            slot_end_q   <= 1'b0;
            slot_hit_q   <= hit_any;
            slot_index_q <= hit_index;
            slot_addr_q  <= step_addr;
            slot_off_q   <= step_off;
            slot_count_q <= step_count;
            slot_tag_q   <= walk_tag_q;
          end
          if (walk_fresh_q) begin
            walk_total_q <= total_after;
          end
          if (!step_stretch_end) begin
            walk_fresh_q <= 1'b0;
            walk_addr_q  <= step_addr + 1'b1;
            walk_off_q   <= {BASE_OFF_W{1'b0}};
            walk_left_q  <= step_left - {{(TOTAL_W - COUNT_W) {1'b0}}, step_count};
          end else if ((total_after == {TOTAL_W{1'b0}}) || entry_next[ENTRY_IDX_W-1]) begin
            // A record has at most 256 entries, so a path length beyond its
            // entries ends the feed instead of walking past the record.
            walk_end_q <= 1'b1;
          end else begin
            // A further entry word holds entries 4k to 4k+3 and lies k words
            // past the first.
            walk_fresh_q <= 1'b1;
            walk_entry_q <= entry_next;
            if (walk_entry_q[1:0] == 2'd3) begin
              walk_wait_q <= 1'b1;
              walk_entry_need_q <= 1'b1;
              walk_entry_addr_q <= walk_path_addr_q + 1'b1 +
                  {{(GA - ENTRY_IDX_W + 2) {1'b0}}, entry_next[ENTRY_IDX_W-1:2]};
            end
          end
        end
      end

      // load the next feed
      if (walk_load) begin
        walk_busy_q <= 1'b1;
        walk_end_q <= (info_total == {TOTAL_W{1'b0}});
        walk_fresh_q <= 1'b1;
        walk_use_path_q <= info_use_path;
        walk_base_q <= load_base;
        for (e = 0; e < 4; e = e + 1) begin
          walk_stretch_addr_q[e] <= load_entry_addr[e];
        end
        walk_path_addr_q <= info_path_addr;
        walk_start_q <= info_start;
        walk_total_q <= info_total;
        walk_entry_q <= {ENTRY_IDX_W{1'b0}};
        walk_tag_q <= info_tag;
        if (info_word) begin
          walk_word_q <= word_head;
        end
      end
    end
  end

  // PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= {LAT{1'b0}};
      sl_valid_q <= {LAT{1'b0}};
      sl_end_q   <= {LAT{1'b0}};
      sl_hit_q   <= {LAT{1'b0}};
      for (stage = 0; stage < LAT; stage = stage + 1) begin
        rd_kind_q[stage]  <= RD_HEADER;
        sl_index_q[stage] <= {STORE_IDX_W{1'b0}};
        sl_off_q[stage]   <= {BASE_OFF_W{1'b0}};
        sl_count_q[stage] <= {COUNT_W{1'b0}};
        sl_tag_q[stage]   <= {TAG_W{1'b0}};
      end
    end else begin
      rd_valid_q <= {rd_valid_q[LAT-2:0], grant};
      sl_valid_q <= {sl_valid_q[LAT-2:0], slot_take};
      sl_end_q   <= {sl_end_q[LAT-2:0], slot_end_q};
      sl_hit_q   <= {sl_hit_q[LAT-2:0], slot_hit_q};
      for (stage = LAT - 1; stage > 0; stage = stage - 1) begin
        rd_kind_q[stage]  <= rd_kind_q[stage-1];
        sl_index_q[stage] <= sl_index_q[stage-1];
        sl_off_q[stage]   <= sl_off_q[stage-1];
        sl_count_q[stage] <= sl_count_q[stage-1];
        sl_tag_q[stage]   <= sl_tag_q[stage-1];
      end
      rd_kind_q[0]  <= src;
      sl_index_q[0] <= slot_hit_q ? slot_index_q : alloc_q;
      sl_off_q[0]   <= slot_off_q;
      sl_count_q[0] <= slot_count_q;
      sl_tag_q[0]   <= slot_tag_q;
    end
  end

  // STORE DATA
  wire [HSL_DATA_W-1:0] slot_word;

  assign slot_word = sl_hit_q[LAT-1] ? store_data_q[sl_index_q[LAT-1]] : glb_rdata;

  always @(posedge clk) begin
    if (grant_data) begin
      store_addr_q[alloc_q] <= slot_addr_q;
    end
    if (slot_here && !sl_end_q[LAT-1] && !sl_hit_q[LAT-1]) begin
      store_data_q[sl_index_q[LAT-1]] <= glb_rdata;
    end
  end

  // ALIGN STAGE
  reg  [   COUNT_W-1:0] align_count_q;
  reg  [     TAG_W-1:0] align_tag_q;
  reg  [HSL_DATA_W-1:0] align_q;
  wire [HSL_DATA_W-1:0] shifted;
  wire [HSL_DATA_W-1:0] keep_mask;
  wire [   COUNT_W-1:0] here_count;

  assign here_count = sl_count_q[LAT-1];
  assign shifted = slot_word >> {sl_off_q[LAT-1], 1'b0};
  assign keep_mask = (here_count[7]) ? {HSL_DATA_W{1'b1}} :
      ~({HSL_DATA_W{1'b1}} << {here_count[6:0], 1'b0});

  // ACCUMULATE STAGE
  reg  [        COUNT_W-1:0] fill_q;
  reg  [HSL_SBUF_ADDR_W-1:0] word_q;
  reg  [     HSL_DATA_W-1:0] acc_q;
  wire [   2*HSL_DATA_W-1:0] combined;
  wire [        COUNT_W-1:0] fill_next;
  wire                       emit;
  wire                       push;
  wire [     HSL_DATA_W-1:0] push_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign combined = {{HSL_DATA_W{1'b0}}, acc_q} |
      ({{HSL_DATA_W{1'b0}}, align_q} << {fill_q[6:0], 1'b0});
  assign fill_next = fill_q + align_count_q;
  assign emit = align_valid_q && fill_next[7];
  assign push = emit || align_end_q;
  assign push_data = emit ? combined[HSL_DATA_W-1:0] : acc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid_q <= 1'b0;
      align_end_q   <= 1'b0;
      align_count_q <= {COUNT_W{1'b0}};
      align_tag_q   <= {TAG_W{1'b0}};
      fill_q        <= {COUNT_W{1'b0}};
      word_q        <= {HSL_SBUF_ADDR_W{1'b0}};
      acc_q         <= {HSL_DATA_W{1'b0}};
    end else begin
      align_valid_q <= slot_here && !sl_end_q[LAT-1];
      align_end_q   <= slot_here && sl_end_q[LAT-1];
      if (slot_here) begin
        align_count_q <= here_count;
        align_tag_q   <= sl_tag_q[LAT-1];
      end

      if (align_valid_q) begin
        fill_q <= {1'b0, fill_next[6:0]};
        acc_q  <= emit ? combined[2*HSL_DATA_W-1:HSL_DATA_W] : combined[HSL_DATA_W-1:0];
      end else if (align_end_q) begin
        fill_q <= {COUNT_W{1'b0}};
        acc_q  <= {HSL_DATA_W{1'b0}};
      end

      if (align_end_q) begin
        word_q <= {HSL_SBUF_ADDR_W{1'b0}};
      end else if (push) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_here) begin
      align_q <= shifted & keep_mask;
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
      .in_data({
        align_tag_q, align_end_q, !align_end_q || (fill_q != {COUNT_W{1'b0}}), word_q, push_data
      }),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(fifo_out),
      .count(fifo_count)
  );

  assign out_data  = fifo_out[HSL_DATA_W-1:0];
  assign out_addr  = fifo_out[HSL_DATA_W+:HSL_SBUF_ADDR_W];
  assign out_write = fifo_out[HSL_DATA_W+HSL_SBUF_ADDR_W];
  assign out_last  = fifo_out[HSL_DATA_W+HSL_SBUF_ADDR_W+1];
  assign out_tag   = fifo_out[HSL_DATA_W+HSL_SBUF_ADDR_W+2+:TAG_W];

  // Port address of the chosen source.
  reg [GA-1:0] port_addr;

  always @(*) begin
    case (src)
      RD_HEADER: port_addr = topo_base;
      RD_ENTRY:  port_addr = walk_entry_addr_q;
      RD_FETCH:  port_addr = fetch_addr_q;
      default:   port_addr = slot_addr_q;
    endcase
  end

  assign glb_we    = 1'b0;
  assign glb_addr  = port_addr;
  assign glb_wdata = {HSL_DATA_W{1'b0}};

endmodule

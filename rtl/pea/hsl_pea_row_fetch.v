// Bank rounds and registered scratchpad requests of a PE row.
module hsl_pea_row_fetch (
    clk,
    rst_n,
    load,
    src_match,
    src_enable,
    align_dq,
    align_dr,
    src_words,
    src_base,
    start,
    halt,
    cur_words,
    src_load,
    write_next,
    write_regions,
    write_addr,
    trail_go,
    trail_addr,
    spad_gnt,
    spad_req,
    spad_we,
    spad_en,
    spad_addr,
    land,
    land_read,
    window_ready,
    fetch_pass,
    prologue,
    slot,
    link_dq,
    link_dr,
    link_words,
    link_base
);

  `include "hsl_defs.vh"
  `include "hsl_spad_word.vh"
  `include "hsl_pea_row.vh"

  localparam integer SOURCES = HSL_ROW_SOURCES;
  localparam integer ACCESSES = HSL_ROW_ACCESSES;
  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer RG = HSL_SPAD_REGIONS;
  localparam integer DQ_W = HSL_ROW_DQ_W;
  localparam integer DR_W = HSL_ROW_DR_W;
  localparam integer INDEX_W = HSL_ROW_INDEX_W;
  localparam integer WORDS_W = HSL_ROW_WORDS_W;
  localparam integer PASS_W = HSL_ROW_PASS_W;
  localparam integer SLOT_W = HSL_ROW_SLOT_W;
  localparam integer LINK_DQ_W = HSL_SLINK_DQ_W;
  localparam [1:0] LAST_STEP = HSL_ROW_PROLOGUE_ROUNDS[1:0] - 2'd1;

  input wire clk;
  input wire rst_n;

  // SOURCES OF THE SCORE
  input wire load;  // taken in every cycle of the allocation state
  input wire [SOURCES-1:0] src_match;
  input wire [SOURCES-1:0] src_enable;
  input wire [DQ_W*SOURCES-1:0] align_dq;
  input wire [DR_W*SOURCES-1:0] align_dr;
  input wire [WORDS_W*SOURCES-1:0] src_words;
  input wire [AW*SOURCES-1:0] src_base;

  // ROUND CONTROL
  input wire start;  // prologue of the first pass of a score
  input wire halt;  // the item ends, so no further round starts
  input wire [WORDS_W-1:0] cur_words;
  input wire src_load;  // the source bank takes the pass in the windows
  input wire write_next;  // the write bank holds or is taking a pass
  input wire [RG-1:0] write_regions;
  input wire [AW-1:0] write_addr;
  input wire trail_go;
  input wire [AW-1:0] trail_addr;

  // SCRATCHPAD REQUEST
  input wire spad_gnt;
  output reg spad_req;
  output reg spad_we;
  output reg [RG-1:0] spad_en;
  output reg [RG*AW-1:0] spad_addr;

  // WINDOW CONTROL
  output reg [ACCESSES-1:0] land;  // windows that shift in this cycle
  output reg [ACCESSES-1:0] land_read;  // of those, the ones that take read data
  output wire window_ready;
  output reg [PASS_W-1:0] fetch_pass;
  output reg prologue;
  output wire [HSL_ROW_SLOT_W-1:0] slot;

  // SOURCE LINKS
  output wire [LINK_DQ_W*SOURCES-1:0] link_dq;
  output wire [DR_W*SOURCES-1:0] link_dr;
  output wire [WORDS_W*SOURCES-1:0] link_words;
  output wire [AW*SOURCES-1:0] link_base;

  // ROUND STATE
  reg  [    SLOT_W-1:0] slot_q;
  reg  [  ACCESSES-1:0] slot_acc_q;  // windows served by the slot in the request register
  reg  [  ACCESSES-1:0] read_acc_q;  // of those, the ones with a read
  reg  [           1:0] step_q;
  reg                   pending_q;  // a round waits for its first slot
  reg                   hold_q;  // the windows hold a pass for the source bank
  reg                   land_last_q;

  wire                  leave;
  wire [   SOURCES-1:0] step_source;
  wire [   SOURCES-1:0] in_range;
  wire [AW*SOURCES-1:0] read_addr;

  assign leave = !spad_req || spad_gnt;

  // SOURCE STATE
  // Each source keeps the index and address of its next word. Both step by
  // one when its window is served, because prologue step t reads word t-dq-1
  // and the round of pass p reads word p-dq+1. The next request is formed
  // from the stepped values, since a source can step in the cycle its next
  // slot is chosen.
  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      localparam integer SOURCE_ACCESS = (source == HSL_ROW_SRC_MIS) ? HSL_ROW_ACC_MIS :
          (source == HSL_ROW_SRC_OPEN1) ? HSL_ROW_ACC_OPEN1 :
          (source == HSL_ROW_SRC_OPEN2) ? HSL_ROW_ACC_OPEN2 :
          (source == HSL_ROW_SRC_GAP1) ? HSL_ROW_ACC_I1 : HSL_ROW_ACC_I2;

      reg         [LINK_DQ_W-1:0] dq_q;
      reg         [     DR_W-1:0] dr_q;
      reg         [  WORDS_W-1:0] words_q;
      reg         [       AW-1:0] base_q;
      reg signed  [  INDEX_W-1:0] index_q;
      reg         [       AW-1:0] addr_q;
      reg                         in_range_q;
      wire signed [     DQ_W-1:0] dq;
      wire        [  WORDS_W-1:0] words;
      wire        [       AW-1:0] base;
      wire signed [  INDEX_W-1:0] first_index;
      wire signed [  INDEX_W-1:0] next_index;
      wire                        next_in_range;

      assign dq = align_dq[source*DQ_W+:DQ_W];
      assign words = src_words[source*WORDS_W+:WORDS_W];
      assign base = src_base[source*AW+:AW];
      assign first_index = src_match[source] ? ~{dq[DQ_W-1], dq} : {INDEX_W{1'b1}};
      assign next_index = index_q + 1'b1;
      assign next_in_range = src_enable[source] && !next_index[INDEX_W-1] && (next_index < $signed(
          {{(INDEX_W - WORDS_W) {1'b0}}, words_q}
      ));
      assign step_source[source] = leave && slot_acc_q[SOURCE_ACCESS];
      assign in_range[source] = step_source[source] ? next_in_range : in_range_q;
      assign read_addr[source*AW+:AW] = step_source[source] ? addr_q + 1'b1 : addr_q;

      assign link_dq[source*LINK_DQ_W+:LINK_DQ_W] = dq_q;
      assign link_dr[source*DR_W+:DR_W] = dr_q;
      assign link_words[source*WORDS_W+:WORDS_W] = words_q;
      assign link_base[source*AW+:AW] = base_q;

      // An absent source keeps a zero alignment so its null window is read
      // through a known lane select.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dq_q       <= {LINK_DQ_W{1'b0}};
          dr_q       <= {DR_W{1'b0}};
          words_q    <= {WORDS_W{1'b0}};
          base_q     <= {AW{1'b0}};
          index_q    <= {INDEX_W{1'b0}};
          addr_q     <= {AW{1'b0}};
          in_range_q <= 1'b0;
        end else if (load) begin
          dq_q <= src_match[source] ? dq[LINK_DQ_W-1:0] : {LINK_DQ_W{1'b0}};
          dr_q <= src_match[source] ? align_dr[source*DR_W+:DR_W] : {DR_W{1'b0}};
          words_q <= words;
          base_q <= base;
          index_q <= first_index;
          addr_q <= base + first_index[AW-1:0];
          in_range_q <= src_enable[source] && !first_index[INDEX_W-1] && (first_index < $signed(
              {{(INDEX_W - WORDS_W) {1'b0}}, words}
          ));
        end else if (step_source[source]) begin
          index_q    <= next_index;
          addr_q     <= read_addr[source*AW+:AW];
          in_range_q <= next_in_range;
        end
      end
    end
  endgenerate

  // NEXT SLOT
  // Reads of a round go first, then the write bank. A read slot without a
  // word to read is passed over and its windows shift in null words with the
  // next slot, but the M read at s-x always takes its cycle, because its
  // landing completes the pass. A new round waits until the source bank has
  // taken the windows, except between prologue rounds.
  wire              load_more;
  wire              round_go;
  wire              open1_read;
  wire              open2_read;
  wire              round_start;
  wire              round_taken;  // a round leaves the queue for its first slot
  reg  [SLOT_W-1:0] first_slot;
  reg  [SLOT_W-1:0] next_slot;

  assign load_more = src_load && (fetch_pass + 1'b1 != cur_words);
  assign round_go = pending_q || load_more;
  assign open1_read = in_range[HSL_ROW_SRC_OPEN1] || in_range[HSL_ROW_SRC_GAP1] ||
      in_range[HSL_ROW_SRC_GAP2];
  assign open2_read = in_range[HSL_ROW_SRC_OPEN2];
  assign round_start = (slot_q != HSL_ROW_SLOT_OPEN1) && (slot_q != HSL_ROW_SLOT_OPEN2);

  always @(*) begin
    if (open1_read) begin
      first_slot = HSL_ROW_SLOT_OPEN1;
    end else begin
      first_slot = open2_read ? HSL_ROW_SLOT_OPEN2 : HSL_ROW_SLOT_MIS;
    end

    case (slot_q)
      HSL_ROW_SLOT_OPEN1: next_slot = open2_read ? HSL_ROW_SLOT_OPEN2 : HSL_ROW_SLOT_MIS;
      HSL_ROW_SLOT_OPEN2: next_slot = HSL_ROW_SLOT_MIS;
      HSL_ROW_SLOT_MIS: begin
        if (prologue && step_q != LAST_STEP) begin
          next_slot = first_slot;
        end else begin
          next_slot = write_next ? HSL_ROW_SLOT_WRITE : HSL_ROW_SLOT_IDLE;
        end
      end
      HSL_ROW_SLOT_TRAIL: next_slot = HSL_ROW_SLOT_IDLE;
      default: begin
        if (write_next) begin
          next_slot = HSL_ROW_SLOT_WRITE;
        end else begin
          next_slot = round_go ? first_slot : HSL_ROW_SLOT_IDLE;
        end
      end
    endcase
    if (halt) begin
      next_slot = HSL_ROW_SLOT_IDLE;
    end
    if (trail_go) begin
      next_slot = HSL_ROW_SLOT_TRAIL;
    end
  end

  // NEXT REQUEST
  // Formed one cycle ahead, so the request leaves the row from registers.
  localparam [ACCESSES-1:0] OPEN1_ACC = (1 << HSL_ROW_ACC_OPEN1) | (1 << HSL_ROW_ACC_I1) |
      (1 << HSL_ROW_ACC_D1) | (1 << HSL_ROW_ACC_I2) | (1 << HSL_ROW_ACC_D2);
  localparam [ACCESSES-1:0] OPEN2_ACC = 1 << HSL_ROW_ACC_OPEN2;
  localparam [ACCESSES-1:0] MIS_ACC = 1 << HSL_ROW_ACC_MIS;

  reg [      RG-1:0] next_en;
  reg [   RG*AW-1:0] next_addr;
  reg                next_we;
  reg [ACCESSES-1:0] next_slot_acc;
  reg [ACCESSES-1:0] next_read_acc;

  always @(*) begin
    next_en       = {RG{1'b0}};
    next_addr     = {RG{write_addr}};
    next_we       = 1'b0;
    next_slot_acc = {ACCESSES{1'b0}};
    case (next_slot)
      HSL_ROW_SLOT_OPEN1: begin
        next_slot_acc = OPEN1_ACC;
        next_en[HSL_SPAD_REGION_M] = in_range[HSL_ROW_SRC_OPEN1];
        next_en[HSL_SPAD_REGION_I1] = in_range[HSL_ROW_SRC_GAP1];
        next_en[HSL_SPAD_REGION_D1] = in_range[HSL_ROW_SRC_GAP1];
        next_en[HSL_SPAD_REGION_I2] = in_range[HSL_ROW_SRC_GAP2];
        next_en[HSL_SPAD_REGION_D2] = in_range[HSL_ROW_SRC_GAP2];
        next_addr[HSL_SPAD_REGION_M*AW+:AW] = read_addr[HSL_ROW_SRC_OPEN1*AW+:AW];
        next_addr[HSL_SPAD_REGION_I1*AW+:AW] = read_addr[HSL_ROW_SRC_GAP1*AW+:AW];
        next_addr[HSL_SPAD_REGION_D1*AW+:AW] = read_addr[HSL_ROW_SRC_GAP1*AW+:AW];
        next_addr[HSL_SPAD_REGION_I2*AW+:AW] = read_addr[HSL_ROW_SRC_GAP2*AW+:AW];
        next_addr[HSL_SPAD_REGION_D2*AW+:AW] = read_addr[HSL_ROW_SRC_GAP2*AW+:AW];
      end
      HSL_ROW_SLOT_OPEN2: begin
        next_slot_acc = OPEN2_ACC | (round_start ? OPEN1_ACC : {ACCESSES{1'b0}});
        next_en[HSL_SPAD_REGION_M] = in_range[HSL_ROW_SRC_OPEN2];
        next_addr[HSL_SPAD_REGION_M*AW+:AW] = read_addr[HSL_ROW_SRC_OPEN2*AW+:AW];
      end
      HSL_ROW_SLOT_MIS: begin
        next_slot_acc = MIS_ACC | ((slot_q == HSL_ROW_SLOT_OPEN2) ? {ACCESSES{1'b0}} : OPEN2_ACC) |
            (round_start ? OPEN1_ACC : {ACCESSES{1'b0}});
        next_en[HSL_SPAD_REGION_M] = in_range[HSL_ROW_SRC_MIS];
        next_addr[HSL_SPAD_REGION_M*AW+:AW] = read_addr[HSL_ROW_SRC_MIS*AW+:AW];
      end
      HSL_ROW_SLOT_WRITE: begin
        next_en = write_regions;
        next_we = 1'b1;
      end
      HSL_ROW_SLOT_TRAIL: begin
        next_en[HSL_SPAD_REGION_I1] = 1'b1;
        next_addr[HSL_SPAD_REGION_I1*AW+:AW] = trail_addr;
        next_we = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Windows read in the next slot, the others of the slot shift in null words.
  always @(*) begin
    next_read_acc = {ACCESSES{1'b0}};
    case (next_slot)
      HSL_ROW_SLOT_OPEN1: begin
        next_read_acc[HSL_ROW_ACC_OPEN1] = in_range[HSL_ROW_SRC_OPEN1];
        next_read_acc[HSL_ROW_ACC_I1] = in_range[HSL_ROW_SRC_GAP1];
        next_read_acc[HSL_ROW_ACC_D1] = in_range[HSL_ROW_SRC_GAP1];
        next_read_acc[HSL_ROW_ACC_I2] = in_range[HSL_ROW_SRC_GAP2];
        next_read_acc[HSL_ROW_ACC_D2] = in_range[HSL_ROW_SRC_GAP2];
      end
      HSL_ROW_SLOT_OPEN2: next_read_acc[HSL_ROW_ACC_OPEN2] = in_range[HSL_ROW_SRC_OPEN2];
      HSL_ROW_SLOT_MIS:   next_read_acc[HSL_ROW_ACC_MIS] = in_range[HSL_ROW_SRC_MIS];
      default: begin
      end
    endcase
  end

  // ROUND REGISTERS
  // Read data returns exactly one cycle after its grant, so a window shifts
  // in the cycle after its slot is left.
  assign window_ready = hold_q || land_last_q;
  assign slot = slot_q;
  assign round_taken = leave && ((slot_q == HSL_ROW_SLOT_IDLE) || (slot_q == HSL_ROW_SLOT_WRITE)) &&
      ((next_slot == HSL_ROW_SLOT_OPEN1) || (next_slot == HSL_ROW_SLOT_OPEN2) ||
       (next_slot == HSL_ROW_SLOT_MIS));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q      <= HSL_ROW_SLOT_IDLE;
      spad_req    <= 1'b0;
      spad_we     <= 1'b0;
      spad_en     <= {RG{1'b0}};
      spad_addr   <= {RG * AW{1'b0}};
      slot_acc_q  <= {ACCESSES{1'b0}};
      read_acc_q  <= {ACCESSES{1'b0}};
      step_q      <= 2'd0;
      prologue    <= 1'b0;
      pending_q   <= 1'b0;
      hold_q      <= 1'b0;
      land        <= {ACCESSES{1'b0}};
      land_read   <= {ACCESSES{1'b0}};
      land_last_q <= 1'b0;
      fetch_pass  <= {PASS_W{1'b0}};
    end else begin
      land        <= leave ? slot_acc_q : {ACCESSES{1'b0}};
      land_read   <= leave ? read_acc_q : {ACCESSES{1'b0}};
      land_last_q <= leave && (slot_q == HSL_ROW_SLOT_MIS) && !(prologue && step_q != LAST_STEP);
      hold_q      <= !halt && window_ready && !src_load;

      if (leave) begin
        slot_q     <= next_slot;
        spad_req   <= (next_en != {RG{1'b0}});
        spad_we    <= next_we;
        spad_en    <= next_en;
        spad_addr  <= next_addr;
        slot_acc_q <= next_slot_acc;
        read_acc_q <= next_read_acc;
      end

      if (leave && slot_q == HSL_ROW_SLOT_MIS && prologue) begin
        step_q <= step_q + 2'd1;
        if (step_q == LAST_STEP) begin
          prologue <= 1'b0;
        end
      end

      if (src_load) begin
        fetch_pass <= fetch_pass + 1'b1;
      end

      if (halt) begin
        pending_q <= 1'b0;
        prologue  <= 1'b0;
      end else if (start) begin
        pending_q  <= 1'b1;
        prologue   <= 1'b1;
        step_q     <= 2'd0;
        fetch_pass <= {PASS_W{1'b0}};
      end else begin
        pending_q <= round_go && !round_taken;
      end
    end
  end

endmodule

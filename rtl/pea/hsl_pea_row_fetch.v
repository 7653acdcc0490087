// Fetch rounds of a PE row: the scratchpad reads of the source words of every pass.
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
    next,
    stop,
    cur_words,
    allow,
    spad_gnt,
    spad_rvalid,
    active,
    pass,
    issue,
    go,
    last,
    pend_mask,
    null_mask,
    read_en,
    read_addr,
    link_dq,
    link_dr,
    link_words,
    link_base
);

  `include "hsl_defs.vh"

  localparam integer SOURCES = 5;
  localparam integer ACCESSES = 7;
  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer RG = HSL_SPAD_REGIONS;

  input wire clk;
  input wire rst_n;

  // SOURCES OF THE SCORE
  input wire load;  // taken in every cycle of the allocation state
  input wire [SOURCES-1:0] src_match;
  input wire [SOURCES-1:0] src_enable;
  input wire [10*SOURCES-1:0] align_dq;
  input wire [4*SOURCES-1:0] align_dr;
  input wire [8*SOURCES-1:0] src_words;
  input wire [AW*SOURCES-1:0] src_base;

  // ROUND CONTROL
  input wire start;  // prologue of the first pass of a score
  input wire next;  // a pass starts, so the next one is fetched
  input wire stop;
  input wire [7:0] cur_words;
  input wire allow;
  input wire spad_gnt;
  input wire spad_rvalid;
  output wire active;
  output wire [7:0] pass;
  output wire issue;
  output wire go;
  output wire last;
  output wire [ACCESSES-1:0] pend_mask;
  output wire [ACCESSES-1:0] null_mask;  // sources that shift in a null word
  output reg [RG-1:0] read_en;
  output reg [RG*AW-1:0] read_addr;

  // SOURCE LINKS
  output wire [8*SOURCES-1:0] link_dq;
  output wire [4*SOURCES-1:0] link_dr;
  output wire [8*SOURCES-1:0] link_words;
  output wire [AW*SOURCES-1:0] link_base;

  // ACCESS MAP
  function [2:0] access_source;
    input [2:0] access;
    begin
      case (access)
        3'd0: access_source = 3'd0;
        3'd1: access_source = 3'd1;
        3'd2: access_source = 3'd2;
        3'd3, 3'd4: access_source = 3'd3;
        default: access_source = 3'd4;
      endcase
    end
  endfunction

  function [2:0] access_region;
    input [2:0] access;
    begin
      case (access)
        3'd3: access_region = HSL_SPAD_REGION_I1[2:0];
        3'd4: access_region = HSL_SPAD_REGION_D1[2:0];
        3'd5: access_region = HSL_SPAD_REGION_I2[2:0];
        3'd6: access_region = HSL_SPAD_REGION_D2[2:0];
        default: access_region = HSL_SPAD_REGION_M[2:0];
      endcase
    end
  endfunction

  // ROUND STATE
  reg                        active_q;
  reg         [         7:0] pass_q;
  reg         [         1:0] slot_q;
  reg         [         1:0] step_q;
  reg                        prologue_q;
  reg         [ACCESSES-1:0] pend_mask_q;

  // ROUND SIGNALS
  reg         [ACCESSES-1:0] acc_in_range;
  reg         [ACCESSES-1:0] slot_mask;
  wire        [ACCESSES-1:0] issue_mask;
  wire        [         1:0] slot_next;
  wire                       round_last;
  integer                    a;

  // SOURCE STATE
  // Each source keeps the index and address of its next word. Both step by
  // one per round, because prologue step t reads word t-dq-1 and pass p reads
  // word p-dq+1, so the scratchpad request comes straight from registers.
  reg signed  [         9:0] dq_q         [0:SOURCES-1];
  reg         [         3:0] dr_q         [0:SOURCES-1];
  reg         [         7:0] words_q      [0:SOURCES-1];
  reg         [      AW-1:0] base_q       [0:SOURCES-1];
  reg signed  [        10:0] index_q      [0:SOURCES-1];
  reg         [      AW-1:0] addr_q       [0:SOURCES-1];
  reg         [ SOURCES-1:0] in_range_q;

  wire signed [        10:0] start_index  [0:SOURCES-1];
  wire signed [        10:0] next_index   [0:SOURCES-1];
  wire signed [         9:0] source_dq    [0:SOURCES-1];
  wire        [      AW-1:0] source_base  [0:SOURCES-1];
  wire        [         7:0] source_words [0:SOURCES-1];

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      assign source_dq[source] = align_dq[source*10+:10];
      assign source_base[source] = src_base[source*AW+:AW];
      assign source_words[source] = src_words[source*8+:8];
      assign start_index[source] = src_match[source] ? ~{source_dq[source][9], source_dq[source]} :
          -11'sd1;
      assign next_index[source] = index_q[source] + 11'sd1;
      assign link_dq[source*8+:8] = dq_q[source][7:0];
      assign link_dr[source*4+:4] = dr_q[source];
      assign link_words[source*8+:8] = words_q[source];
      assign link_base[source*AW+:AW] = base_q[source];

      // An absent source keeps a zero alignment so its null window is read
      // through a known lane select.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dq_q[source]       <= 10'sd0;
          dr_q[source]       <= 4'd0;
          words_q[source]    <= 8'd0;
          base_q[source]     <= {AW{1'b0}};
          index_q[source]    <= 11'sd0;
          addr_q[source]     <= {AW{1'b0}};
          in_range_q[source] <= 1'b0;
        end else if (load) begin
          dq_q[source] <= src_match[source] ? source_dq[source] : 10'sd0;
          dr_q[source] <= src_match[source] ? align_dr[source*4+:4] : 4'd0;
          words_q[source] <= source_words[source];
          base_q[source] <= source_base[source];
          index_q[source] <= start_index[source];
          addr_q[source] <= source_base[source] + start_index[source][AW-1:0];
          in_range_q[source] <= src_enable[source] && !start_index[source][10] &&
              (start_index[source] < $signed(
              {3'd0, source_words[source]}
          ));
        end else if (go && round_last) begin
          index_q[source] <= next_index[source];
          addr_q[source] <= addr_q[source] + 1'b1;
          in_range_q[source] <= src_enable[source] && !next_index[source][10] &&
              (next_index[source] < $signed(
              {3'd0, words_q[source]}
          ));
        end
      end
    end
  endgenerate

  // ROUND SLOTS
  // A round reads every source once. Slot 0 reads M at s-x and the four gap
  // banks together, slots 1 and 2 read the two M opening sources.

  always @(*) begin
    for (a = 0; a < ACCESSES; a = a + 1) begin
      acc_in_range[a] = in_range_q[access_source(a[2:0])];
    end
    case (slot_q)
      2'd0: slot_mask = 7'b1111001;
      2'd1: slot_mask = 7'b0000010;
      default: slot_mask = 7'b0000100;
    endcase
  end

  assign issue_mask = (active_q && allow) ? (acc_in_range & slot_mask) : {ACCESSES{1'b0}};
  assign issue = |issue_mask;
  assign go = active_q && allow && (!issue || spad_gnt);
  assign slot_next = (slot_q == 2'd0 && acc_in_range[1]) ? 2'd1 :
      (slot_q != 2'd2 && acc_in_range[2]) ? 2'd2 : 2'd3;
  assign round_last = (slot_next == 2'd3);
  assign last = round_last && (!prologue_q || step_q == 2'd2);
  assign null_mask = (go && (slot_q == 2'd0)) ? ~acc_in_range : {ACCESSES{1'b0}};

  // Read data arrives exactly one cycle after its grant.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      pass_q      <= 8'd0;
      slot_q      <= 2'd0;
      step_q      <= 2'd0;
      prologue_q  <= 1'b0;
      pend_mask_q <= {ACCESSES{1'b0}};
    end else begin
      if (spad_rvalid) begin
        pend_mask_q <= {ACCESSES{1'b0}};
      end
      if (go) begin
        pend_mask_q <= issue_mask;
        if (round_last) begin
          slot_q <= 2'd0;
          step_q <= step_q + 2'd1;
        end else begin
          slot_q <= slot_next;
        end
        if (last) begin
          active_q <= 1'b0;
        end
      end
      if (start) begin
        pass_q     <= 8'd0;
        active_q   <= 1'b1;
        slot_q     <= 2'd0;
        step_q     <= 2'd0;
        prologue_q <= 1'b1;
      end
      if (stop) begin
        active_q <= 1'b0;
      end
      if (next && (pass_q + 8'd1 != cur_words)) begin
        active_q   <= 1'b1;
        pass_q     <= pass_q + 8'd1;
        slot_q     <= 2'd0;
        step_q     <= 2'd0;
        prologue_q <= 1'b0;
      end
    end
  end

  // BANK REQUESTS
  always @(*) begin
    read_en   = {RG{1'b0}};
    read_addr = {RG * AW{1'b0}};
    for (a = 0; a < ACCESSES; a = a + 1) begin
      if (issue_mask[a]) begin
        read_en[access_region(a[2:0])] = 1'b1;
        read_addr[access_region(a[2:0])*AW+:AW] = addr_q[access_source(a[2:0])];
      end
    end
  end

  assign active = active_q;
  assign pass = pass_q;
  assign pend_mask = pend_mask_q;

endmodule

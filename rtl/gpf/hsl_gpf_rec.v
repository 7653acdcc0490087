// Path record writer: vertex list to header and sequence entries in the IR half.
module hsl_gpf_rec (
    clk,
    rst_n,
    path_we,
    path_index,
    path_vertex,
    start,
    reverse,
    vertices,
    record_addr,
    vertex_base,
    r_end_a,
    r_start_b,
    rank,
    record_index,
    chain_a,
    chain_b,
    truncated,
    busy,
    done,
    distance,
    cache_req_valid,
    cache_req_ready,
    cache_req_addr,
    cache_resp_valid,
    cache_resp_data,
    glb_req,
    glb_addr,
    glb_wdata,
    glb_gnt
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;

  // PATH BUFFER FILL
  input wire path_we;
  input wire [HSL_PATH_POS_W-1:0] path_index;
  input wire [HSL_VERTEX_W-1:0] path_vertex;

  // RECORD REQUEST
  input wire start;
  input wire reverse;
  input wire [HSL_PATH_COUNT_W-1:0] vertices;
  input wire [HSL_GLB_ADDR_W-1:0] record_addr;
  input wire [HSL_GLB_ADDR_W-1:0] vertex_base;
  input wire [HSL_OFFSET_W-1:0] r_end_a;
  input wire [HSL_OFFSET_W-1:0] r_start_b;
  input wire [HSL_RANK_W-1:0] rank;
  input wire [HSL_PAIR_PATHS_W-1:0] record_index;  // records of the pair already written
  input wire [HSL_CHAIN_IDX_W-1:0] chain_a;
  input wire [HSL_CHAIN_IDX_W-1:0] chain_b;
  input wire truncated;
  output wire busy;
  output wire done;
  output wire [HSL_DIST_W-1:0] distance;

  // ARC CACHE
  output wire cache_req_valid;
  input wire cache_req_ready;
  output wire [HSL_GLB_ADDR_W-1:0] cache_req_addr;
  input wire cache_resp_valid;
  input wire [HSL_DATA_W-1:0] cache_resp_data;

  // BUFFER WRITES
  output wire glb_req;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;

  localparam [1:0] LAST_SLOT = 2'd3;  // four entries per word
  localparam integer CODE_W = HSL_PREC_CODE_W;
  localparam integer CODES_W = HSL_PREC_CODES * CODE_W;
  localparam integer PAST_CODES = HSL_PAIR_CODES + HSL_PREC_CODES;
  localparam [HSL_PAIR_PATHS_W-1:0] FIRST_LISTED = HSL_PAIR_CODES[HSL_PAIR_PATHS_W-1:0];
  localparam [HSL_PAIR_PATHS_W-1:0] PAST_LISTED = PAST_CODES[HSL_PAIR_PATHS_W-1:0];

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_VERTEX = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_ENTRY = 3'd4;
  localparam [2:0] ST_WRITE = 3'd5;
  localparam [2:0] ST_HEADER = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;

  reg  [                 2:0] state_q;
  reg                         reverse_q;
  reg  [                 8:0] vertices_q;
  reg  [                 8:0] position_q;
  reg  [                15:0] record_addr_q;
  reg  [                15:0] write_addr_q;
  reg  [                15:0] vertex_base_q;
  reg  [                15:0] r_end_a_q;
  reg  [                15:0] r_start_b_q;
  reg  [                 4:0] rank_q;
  reg  [                11:0] chain_a_q;
  reg  [                11:0] chain_b_q;
  reg                         truncated_q;
  reg  [                20:0] distance_q;
  reg  [                15:0] vertex_q;
  reg  [               255:0] word_q;
  reg  [                 1:0] slot_q;

  // PAIR IN WORK
  reg  [HSL_PAIR_PATHS_W-1:0] written_q;  // records of the pair before this one
  reg  [         CODES_W-1:0] codes_q;

  // PATH BUFFER
  wire [                 7:0] read_index;
  wire [                15:0] buffer_vertex;
  wire                        buffer_read;
  wire [                 8:0] last_position;

  assign last_position = vertices_q - 9'd1;
  assign read_index = reverse_q ? (last_position[7:0] - position_q[7:0]) : position_q[7:0];
  assign buffer_read = (state_q == ST_READ);

  hsl_ram_1p #(
      .WIDTH (16),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_path (
      .clk  (clk),
      .en   (path_we || buffer_read),
      .we   (path_we),
      .addr (path_we ? path_index : read_index),
      .wdata(path_vertex),
      .rdata(buffer_vertex)
  );

  // VERTEX ENTRY
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          63:0] vertex_entry;  // degree and edge start unused
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          23:0] seq_base;
  wire [          15:0] seq_length;
  wire                  first;
  wire                  last;
  wire [          23:0] entry_base;
  wire [          15:0] entry_length;
  wire [HSL_PENT_W-1:0] entry;

  assign vertex_entry = cache_resp_data[vertex_q[1:0]*HSL_VX_W+:HSL_VX_W];
  assign seq_base = vertex_entry[HSL_VX_SEQ_BASE_LSB+:HSL_VX_SEQ_BASE_W];
  assign seq_length = vertex_entry[HSL_VX_LENGTH_LSB+:HSL_VX_LENGTH_W];
  assign first = (position_q == 9'd0);
  assign last = (position_q == last_position);

  // A chain end past the vertex end is taken as an empty suffix.
  assign entry_base = first ? seq_base + {8'd0, r_end_a_q} : seq_base;
  assign entry_length = first ? ((seq_length > r_end_a_q) ? seq_length - r_end_a_q : 16'd0) :
      last ? r_start_b_q : seq_length;

  assign entry = {
    {(HSL_PENT_W - HSL_PENT_SEQ_LEN_LSB - 16) {1'b0}}, entry_length, entry_base, vertex_q
  };

  // HEADER
  // The next record's address is summed a cycle after the request is taken,
  // so the sum does not sit in front of the buffer write data. The header
  // is written at least four cycles later.
  wire [255:0] header;
  reg  [ 15:0] next_record_q;

  always @(posedge clk) begin
    next_record_q <= record_addr_q + 16'd1 + {9'd0, vertices_q[8:2]} +
        {15'd0, (vertices_q[1:0] != 2'd0)};
  end

  assign header = {
    {(256 - HSL_PREC_WORDS_LSB - CODES_W) {1'b0}},
    codes_q,
    next_record_q,
    truncated_q,
    chain_a_q,
    chain_b_q,
    rank_q,
    {7'd0, vertices_q},
    distance_q[19:0]
  };

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      reverse_q     <= 1'b0;
      vertices_q    <= 9'd0;
      position_q    <= 9'd0;
      record_addr_q <= 16'd0;
      write_addr_q  <= 16'd0;
      vertex_base_q <= 16'd0;
      r_end_a_q     <= 16'd0;
      r_start_b_q   <= 16'd0;
      rank_q        <= 5'd0;
      written_q     <= {HSL_PAIR_PATHS_W{1'b0}};
      chain_a_q     <= 12'd0;
      chain_b_q     <= 12'd0;
      truncated_q   <= 1'b0;
      distance_q    <= 21'd0;
      vertex_q      <= 16'd0;
      slot_q        <= 2'd0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            reverse_q     <= reverse;
            vertices_q    <= vertices;
            position_q    <= 9'd0;
            record_addr_q <= record_addr;
            write_addr_q  <= record_addr + 16'd1;
            vertex_base_q <= vertex_base;
            r_end_a_q     <= r_end_a;
            r_start_b_q   <= r_start_b;
            rank_q        <= rank;
            written_q     <= record_index;
            chain_a_q     <= chain_a;
            chain_b_q     <= chain_b;
            truncated_q   <= truncated;
            distance_q    <= 21'd0;
            slot_q        <= 2'd0;
            state_q       <= ST_READ;
          end
        end
        ST_READ: begin
          state_q <= ST_VERTEX;
        end
        ST_VERTEX: begin
          vertex_q <= buffer_vertex;
          state_q  <= ST_WAIT;
        end
        ST_WAIT: begin
          if (cache_req_ready) begin
            state_q <= ST_ENTRY;
          end
        end
        ST_ENTRY: begin
          if (cache_resp_valid) begin
            distance_q <= distance_q + {5'd0, entry_length};
            slot_q     <= slot_q + 2'd1;
            if (last || (slot_q == LAST_SLOT)) begin
              state_q <= ST_WRITE;
            end else begin
              position_q <= position_q + 9'd1;
              state_q    <= ST_READ;
            end
          end
        end
        ST_WRITE: begin
          if (glb_gnt) begin
            write_addr_q <= write_addr_q + 16'd1;
            slot_q       <= 2'd0;
            if (last) begin
              state_q <= ST_HEADER;
            end else begin
              position_q <= position_q + 9'd1;
              state_q    <= ST_READ;
            end
          end
        end
        ST_HEADER: begin
          if (glb_gnt) begin
            state_q <= ST_DONE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // LENGTH CODES
  // The header of a pair's record n lists the codes of its records 4 to
  // n - 1, so a record's own code is added only after its header is written.
  wire [HSL_PAIR_PATHS_W-1:0] code_slot;
  wire [          CODE_W-1:0] code;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 8:0] vertices_less_one;  // the code is ceil(V/4) - 1
  /* verilator lint_on UNUSEDSIGNAL */

  assign code_slot = written_q - FIRST_LISTED;
  assign vertices_less_one = vertices_q - 9'd1;
  assign code = vertices_less_one[2+:CODE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      codes_q <= {CODES_W{1'b0}};
    end else if ((state_q == ST_IDLE) && start && (record_index == {HSL_PAIR_PATHS_W{1'b0}})) begin
      codes_q <= {CODES_W{1'b0}};
    end else if ((state_q == ST_HEADER) && glb_gnt && (written_q >= FIRST_LISTED) &&
                 (written_q < PAST_LISTED)) begin
      codes_q[code_slot*CODE_W+:CODE_W] <= code;
    end
  end

  // ENTRY PACKING
  always @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      word_q <= 256'd0;
    end else if ((state_q == ST_ENTRY) && cache_resp_valid) begin
      word_q[slot_q*HSL_PENT_W+:HSL_PENT_W] <= entry;
    end else if ((state_q == ST_WRITE) && glb_gnt) begin
      word_q <= 256'd0;
    end
  end

  assign busy            = (state_q != ST_IDLE);
  assign done            = (state_q == ST_DONE);
  assign distance        = distance_q[19:0];
  assign cache_req_valid = (state_q == ST_WAIT);
  assign cache_req_addr  = vertex_base_q + {2'd0, vertex_q[15:2]};
  assign glb_req         = (state_q == ST_WRITE) || (state_q == ST_HEADER);
  assign glb_addr        = (state_q == ST_HEADER) ? record_addr_q : write_addr_q;
  assign glb_wdata       = (state_q == ST_HEADER) ? header : word_q;

endmodule

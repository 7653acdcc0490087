// Bubble lookup of a chain pair through the bubble index, and its listed alleles.
module hsl_gpf_bubble (
    clk,
    rst_n,
    start,
    abort,
    entry_vertex,
    exit_vertex,
    topo_base,
    bubble_base,
    index_base,
    paths_offset,
    lookup_done,
    found,
    first_row,
    record_valid,
    record_vertices,
    rank,
    record_taken,
    list_done,
    path_we,
    path_index,
    path_vertex,
    cache_req_valid,
    cache_req_ready,
    cache_req_addr,
    cache_resp_valid,
    cache_resp_data
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;

  // LOOKUP
  input wire start;
  input wire abort;
  input wire [HSL_VERTEX_W-1:0] entry_vertex;
  input wire [HSL_VERTEX_W-1:0] exit_vertex;
  input wire [HSL_GLB_ADDR_W-1:0] topo_base;
  input wire [HSL_GLB_ADDR_W-1:0] bubble_base;
  input wire [HSL_GLB_ADDR_W-1:0] index_base;
  input wire [HSL_BB_PATHS_OFF_W-1:0] paths_offset;
  output wire lookup_done;
  output wire found;
  output wire [HSL_ROW_ID_W-1:0] first_row;

  // ALLELES (one record request per allele)
  output wire record_valid;
  output wire [HSL_PATH_COUNT_W-1:0] record_vertices;
  output wire [HSL_RANK_W-1:0] rank;
  input wire record_taken;
  output wire list_done;

  // PATH BUFFER FILL
  output wire path_we;
  output wire [HSL_PATH_POS_W-1:0] path_index;
  output wire [HSL_VERTEX_W-1:0] path_vertex;

  // ARC CACHE
  output wire cache_req_valid;
  input wire cache_req_ready;
  output wire [HSL_GLB_ADDR_W-1:0] cache_req_addr;
  input wire cache_resp_valid;
  input wire [HSL_DATA_W-1:0] cache_resp_data;

  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_INDEX = 4'd1;
  localparam [3:0] ST_INDEX_WAIT = 4'd2;
  localparam [3:0] ST_TABLE = 4'd3;
  localparam [3:0] ST_TABLE_WAIT = 4'd4;
  localparam [3:0] ST_ALLELE = 4'd5;
  localparam [3:0] ST_ALLELE_WAIT = 4'd6;
  localparam [3:0] ST_INNER = 4'd7;
  localparam [3:0] ST_INNER_WAIT = 4'd8;
  localparam [3:0] ST_RECORD = 4'd9;
  localparam [3:0] ST_LOOKED_UP = 4'd10;
  localparam [3:0] ST_LISTED = 4'd11;

  reg  [             3:0] state_q;
  reg  [            15:0] entry_q;
  reg  [            15:0] exit_q;
  reg                     found_q;
  reg  [HSL_ROW_ID_W-1:0] first_row_q;
  reg  [             5:0] alleles_q;
  reg  [             5:0] allele_q;
  reg  [            31:0] allele_area_q;  // byte offset of the allele's count word in the image
  reg  [            31:0] inner_byte_q;  // byte offset of the next interior vertex
  reg  [            15:0] inner_count_q;
  reg  [            15:0] inner_q;

  // WORD FIELDS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    HSL_BB_W-1:0] low_entry;
  wire [    HSL_BB_W-1:0] high_entry;
  wire [            31:0] allele_word;
  wire [    HSL_BB_W-1:0] match_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  HSL_BIDX_W-1:0] index_entry;
  wire [            15:0] inner_vertex;
  wire                    low_match;
  wire                    high_match;

  assign index_entry = cache_resp_data[entry_q[3:0]*HSL_BIDX_W+:HSL_BIDX_W];
  assign low_entry = cache_resp_data[0+:HSL_BB_W];
  assign high_entry = cache_resp_data[HSL_BB_W+:HSL_BB_W];
  assign low_match = (low_entry[HSL_BB_ENTRY_LSB+:16] == entry_q) &&
      (low_entry[HSL_BB_EXIT_LSB+:16] == exit_q) && (low_entry[HSL_BB_PATH_COUNT_LSB+:8] != 8'd0);
  assign high_match = (high_entry[HSL_BB_ENTRY_LSB+:16] == entry_q) &&
      (high_entry[HSL_BB_EXIT_LSB+:16] == exit_q) && (high_entry[HSL_BB_PATH_COUNT_LSB+:8] != 8'd0);
  assign match_entry = low_match ? low_entry : high_entry;
  assign allele_word = cache_resp_data[allele_area_q[4:2]*32+:32];
  assign inner_vertex = cache_resp_data[inner_byte_q[4:1]*16+:16];

  // REQUEST ADDRESS
  // The address of the next request is registered in the state before it,
  // so the base sums are not in front of the arc cache's line select. The
  // bases are loaded from the image header before the tile's first lookup.
  reg  [HSL_GLB_ADDR_W-1:0] req_addr_q;
  reg  [HSL_GLB_ADDR_W-1:0] table_base_q;  // bubble_base less one, as index entries count from 1
  wire [              31:0] inner_first;
  wire [              31:0] inner_next;
  wire [              31:0] allele_next;

  assign inner_first = allele_area_q + 32'd4;
  assign inner_next = inner_byte_q + 32'd2;
  assign allele_next = inner_byte_q + {30'd0, inner_byte_q[1], 1'b0};
  assign cache_req_addr = req_addr_q;

  assign cache_req_valid = (state_q == ST_INDEX) || (state_q == ST_TABLE) ||
      (state_q == ST_ALLELE) || ((state_q == ST_INNER) && (inner_q != inner_count_q));

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      entry_q       <= 16'd0;
      exit_q        <= 16'd0;
      found_q       <= 1'b0;
      first_row_q   <= {HSL_ROW_ID_W{1'b0}};
      alleles_q     <= 6'd0;
      allele_q      <= 6'd0;
      allele_area_q <= 32'd0;
      inner_byte_q  <= 32'd0;
      inner_count_q <= 16'd0;
      inner_q       <= 16'd0;
      req_addr_q    <= {HSL_GLB_ADDR_W{1'b0}};
      table_base_q  <= {HSL_GLB_ADDR_W{1'b0}};
    end else if (abort) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            entry_q      <= entry_vertex;
            exit_q       <= exit_vertex;
            found_q      <= 1'b0;
            req_addr_q   <= index_base + {4'd0, entry_vertex[15:4]};
            table_base_q <= bubble_base - 16'd1;
            state_q      <= ST_INDEX;
          end
        end

        // LOOKUP
        ST_INDEX: begin
          if (cache_req_ready) begin
            state_q <= ST_INDEX_WAIT;
          end
        end
        ST_INDEX_WAIT: begin
          if (cache_resp_valid) begin
            req_addr_q <= table_base_q + index_entry;
            state_q    <= (index_entry == {HSL_BIDX_W{1'b0}}) ? ST_LOOKED_UP : ST_TABLE;
          end
        end
        ST_TABLE: begin
          if (cache_req_ready) begin
            state_q <= ST_TABLE_WAIT;
          end
        end
        ST_TABLE_WAIT: begin
          if (cache_resp_valid) begin
            found_q       <= low_match || high_match;
            first_row_q   <= match_entry[HSL_BB_FIRST_ROW_LSB+:HSL_ROW_ID_W];
            alleles_q     <= match_entry[HSL_BB_PATH_COUNT_LSB+:6];
            allele_q      <= 6'd0;
            allele_area_q <= paths_offset + match_entry[HSL_BB_PATHS_OFF_LSB+:32];
            state_q       <= ST_LOOKED_UP;
          end
        end
        ST_LOOKED_UP: begin
          req_addr_q <= topo_base + allele_area_q[20:5];
          state_q    <= found_q ? ST_ALLELE : ST_IDLE;
        end

        // LISTED ALLELES
        ST_ALLELE: begin
          if (allele_q == alleles_q) begin
            state_q <= ST_LISTED;
          end else if (cache_req_ready) begin
            state_q <= ST_ALLELE_WAIT;
          end
        end
        ST_ALLELE_WAIT: begin
          if (cache_resp_valid) begin
            inner_count_q <= allele_word[15:0];
            inner_q       <= 16'd0;
            inner_byte_q  <= inner_first;
            req_addr_q    <= topo_base + inner_first[20:5];
            state_q       <= ST_INNER;
          end
        end
        ST_INNER: begin
          if (inner_q == inner_count_q) begin
            // The next allele starts at the next 4 B boundary.
            allele_area_q <= allele_next;
            req_addr_q    <= topo_base + allele_next[20:5];
            state_q       <= ST_RECORD;
          end else if (cache_req_ready) begin
            state_q <= ST_INNER_WAIT;
          end
        end
        ST_INNER_WAIT: begin
          if (cache_resp_valid) begin
            inner_q      <= inner_q + 16'd1;
            inner_byte_q <= inner_next;
            req_addr_q   <= topo_base + inner_next[20:5];
            state_q      <= ST_INNER;
          end
        end
        ST_RECORD: begin
          if (record_taken) begin
            allele_q <= allele_q + 6'd1;
            state_q  <= ST_ALLELE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // PATH BUFFER FILL
  // Alleles are written in path order: entry, interior vertices, exit.
  wire count_we;
  wire inner_we;
  wire exit_we;

  assign count_we = (state_q == ST_ALLELE_WAIT) && cache_resp_valid;
  assign inner_we = (state_q == ST_INNER_WAIT) && cache_resp_valid;
  assign exit_we = (state_q == ST_INNER) && (inner_q == inner_count_q);
  assign path_we = count_we || inner_we || exit_we;
  assign path_index = count_we ? 8'd0 : inner_we ? inner_q[7:0] + 8'd1 : inner_count_q[7:0] + 8'd1;
  assign path_vertex = count_we ? entry_q : inner_we ? inner_vertex : exit_q;

  // OUTPUTS
  assign lookup_done = (state_q == ST_LOOKED_UP);
  assign found = found_q;
  assign first_row = first_row_q;
  assign record_valid = (state_q == ST_RECORD);
  assign record_vertices = inner_count_q[8:0] + 9'd2;
  assign rank = allele_q[4:0];
  assign list_done = (state_q == ST_LISTED);

endmodule

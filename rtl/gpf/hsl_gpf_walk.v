// Walk from a target node back to node 0 through the parent links, into the path buffer.
module hsl_gpf_walk (
    clk,
    rst_n,
    abort,
    start,
    target_vertex,
    source_vertex,
    parent,
    busy,
    too_long,
    path_valid,
    path_vertices,
    path_taken,
    path_we,
    path_index,
    path_vertex,
    node_read,
    node_addr,
    node_port_free,
    node_word
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;
  input wire abort;

  // WALK REQUEST
  input wire start;
  input wire [HSL_VERTEX_W-1:0] target_vertex;
  input wire [HSL_VERTEX_W-1:0] source_vertex;
  input wire [HSL_PATH_NODE_W-1:0] parent;
  output wire busy;
  output wire too_long;

  // PATH HANDOFF
  output wire path_valid;
  output wire [HSL_PATH_COUNT_W-1:0] path_vertices;
  input wire path_taken;
  output wire path_we;
  output wire [HSL_PATH_POS_W-1:0] path_index;
  output wire [HSL_VERTEX_W-1:0] path_vertex;

  // NODE STORE READS (a node write of the search wins the port)
  output wire node_read;
  output wire [HSL_PATH_NODE_W-1:0] node_addr;
  input wire node_port_free;
  input wire [HSL_VERTEX_W+HSL_PATH_NODE_W-1:0] node_word;

  localparam [8:0] PATH_LIMIT = HSL_PATH_MAX_VERTICES[8:0];
  localparam [HSL_PATH_NODE_W-1:0] ROOT_NODE = {HSL_PATH_NODE_W{1'b0}};

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_DATA = 3'd2;
  localparam [2:0] ST_PATH = 3'd3;
  localparam [2:0] ST_LONG = 3'd4;

  reg [2:0] state_q;
  reg [HSL_PATH_NODE_W-1:0] node_q;
  reg [8:0] count_q;
  reg [HSL_VERTEX_W-1:0] source_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      node_q   <= ROOT_NODE;
      count_q  <= 9'd0;
      source_q <= {HSL_VERTEX_W{1'b0}};
    end else if (abort) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            node_q   <= parent;
            count_q  <= 9'd1;
            source_q <= source_vertex;
            state_q  <= ST_READ;
          end
        end
        ST_READ: begin
          if (node_port_free) begin
            state_q <= ST_DATA;
          end
        end
        ST_DATA: begin
          count_q <= count_q + 9'd1;
          node_q  <= node_word[0+:HSL_PATH_NODE_W];
          if (node_q == ROOT_NODE) begin
            state_q <= ST_PATH;
          end else if (count_q == PATH_LIMIT - 9'd1) begin
            // Too long to store, the path still counts toward k.
            state_q <= ST_LONG;
          end else begin
            state_q <= ST_READ;
          end
        end
        ST_PATH: begin
          if (path_taken) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // PATH BUFFER FILL
  // Node 0 is the source. It is never written, and a walk that reaches it
  // takes the source vertex from the request.
  assign path_we = start && (state_q == ST_IDLE) || (state_q == ST_DATA);
  assign path_index = (state_q == ST_IDLE) ? 8'd0 : count_q[7:0];
  assign path_vertex = (state_q == ST_IDLE) ? target_vertex :
      (node_q == ROOT_NODE) ? source_q : node_word[HSL_PATH_NODE_W+:HSL_VERTEX_W];

  // OUTPUTS
  assign node_read = (state_q == ST_READ) && node_port_free;
  assign node_addr = node_q;
  assign busy = (state_q != ST_IDLE);
  assign too_long = (state_q == ST_LONG);
  assign path_valid = (state_q == ST_PATH);
  assign path_vertices = count_q;

endmodule

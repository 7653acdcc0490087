// Synchronous valid/ready FIFO with registered outputs and full throughput.
module hsl_fifo #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 8,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  `include "hsl_defs.vh"

  localparam integer PTR_W = $clog2(DEPTH);
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  reg                in_ready_q;
  reg                out_valid_q;
  reg  [  WIDTH-1:0] out_data_q;
  reg  [COUNT_W-1:0] count_q;

  wire               push;
  wire               pop;

  assign push      = in_valid && in_ready_q;
  assign pop       = out_valid_q && out_ready;

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign count     = count_q;

  // TOTAL COUNT
  wire [COUNT_W-1:0] count_next;

  assign count_next = count_q + (push ? COUNT_ONE : {COUNT_W{1'b0}}) - (pop ? COUNT_ONE : {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= {COUNT_W{1'b0}};
      in_ready_q <= 1'b0;
    end else begin
      count_q    <= count_next;
      in_ready_q <= (count_next != FULL_COUNT);
    end
  end

  generate
    if (WIDTH * DEPTH <= HSL_RAM_FLOP_BITS) begin : g_flops

      // HEAD REGISTER AND BODY
      // The head is out_data_q. The body holds the DEPTH-1 entries behind it.
      localparam integer BODY_DEPTH = DEPTH - 1;
      localparam integer BODY_PTR_W = (BODY_DEPTH > 1) ? $clog2(BODY_DEPTH) : 1;
      localparam [BODY_PTR_W-1:0] BODY_PTR_ONE = 1;
      localparam [BODY_PTR_W-1:0] BODY_LAST = BODY_DEPTH[BODY_PTR_W-1:0] - BODY_PTR_ONE;

      reg  [     WIDTH-1:0] body_q        [0:BODY_DEPTH-1];
      reg  [BODY_PTR_W-1:0] body_wr_ptr_q;
      reg  [BODY_PTR_W-1:0] body_rd_ptr_q;
      reg  [   COUNT_W-1:0] body_count_q;

      wire                  head_load;
      wire                  body_empty;
      wire                  body_push;
      wire                  body_pop;

      assign head_load  = !out_valid_q || pop;
      assign body_empty = (body_count_q == {COUNT_W{1'b0}});
      assign body_push  = push && !(head_load && body_empty);
      assign body_pop   = head_load && !body_empty;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_valid_q   <= 1'b0;
          body_wr_ptr_q <= {BODY_PTR_W{1'b0}};
          body_rd_ptr_q <= {BODY_PTR_W{1'b0}};
          body_count_q  <= {COUNT_W{1'b0}};
        end else begin
          if (head_load) begin
            out_valid_q <= !body_empty || push;
          end

          if (body_push) begin
            if (body_wr_ptr_q == BODY_LAST) begin
              body_wr_ptr_q <= {BODY_PTR_W{1'b0}};
            end else begin
              body_wr_ptr_q <= body_wr_ptr_q + BODY_PTR_ONE;
            end
          end

          if (body_pop) begin
            if (body_rd_ptr_q == BODY_LAST) begin
              body_rd_ptr_q <= {BODY_PTR_W{1'b0}};
            end else begin
              body_rd_ptr_q <= body_rd_ptr_q + BODY_PTR_ONE;
            end
          end

          if (body_push && !body_pop) begin
            body_count_q <= body_count_q + COUNT_ONE;
          end else if (body_pop && !body_push) begin
            body_count_q <= body_count_q - COUNT_ONE;
          end
        end
      end

      always @(posedge clk) begin
        if (body_push) begin
          body_q[body_wr_ptr_q] <= in_data;
        end
      end

      // Read mux as an AND-OR over the used entries, so a DEPTH that is not
      // a power of two leaves no read past the end of the array.
      wire [WIDTH-1:0] body_pick[0:BODY_DEPTH];

      assign body_pick[0] = {WIDTH{1'b0}};

      genvar entry;
      for (entry = 0; entry < BODY_DEPTH; entry = entry + 1) begin : g_pick
        localparam [BODY_PTR_W-1:0] INDEX = entry;
        assign body_pick[entry+1] = body_pick[entry] |
            ({WIDTH{body_rd_ptr_q == INDEX}} & body_q[entry]);
      end

      always @(posedge clk) begin
        if (body_pop) begin
          out_data_q <= body_pick[BODY_DEPTH];
        end else if (head_load && push) begin
          out_data_q <= in_data;
        end
      end

    end else begin : g_ram

      // RAM AND PREFETCH STAGE
      // Entries leave the RAM in order into a two-entry output stage
      // (out_data_q, then spare_data_q). A push bypasses the RAM when the RAM
      // is empty and the stage has room, so an idle FIFO has one cycle of
      // latency.
      localparam [PTR_W-1:0] PTR_ONE = 1;
      localparam [PTR_W-1:0] RAM_LAST = DEPTH[PTR_W-1:0] - PTR_ONE;

      reg  [  PTR_W-1:0] ram_wr_ptr_q;
      reg  [  PTR_W-1:0] ram_rd_ptr_q;
      reg  [COUNT_W-1:0] ram_count_q;
      reg                read_pending_q;
      reg  [        1:0] stage_count_q;
      reg  [  WIDTH-1:0] spare_data_q;

      wire [  WIDTH-1:0] ram_rd_data;
      wire [        1:0] stage_kept;
      wire               ram_empty;
      wire               bypass;
      wire               ram_push;
      wire               ram_read;
      wire [        1:0] stage_count_next;
      wire [  WIDTH-1:0] first_arrival;

      assign stage_kept = stage_count_q - {1'b0, pop};
      assign ram_empty = (ram_count_q == {COUNT_W{1'b0}});
      assign bypass = push && ram_empty && ((stage_kept + {1'b0, read_pending_q}) < 2'd2);
      assign ram_push = push && !bypass;
      assign ram_read = !ram_empty && ((stage_kept + {1'b0, read_pending_q}) < 2'd2);
      assign stage_count_next = stage_kept + {1'b0, read_pending_q} + {1'b0, bypass};
      assign first_arrival = read_pending_q ? ram_rd_data : in_data;

      hsl_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(PTR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (ram_read),
          .rd_addr(ram_rd_ptr_q),
          .rd_data(ram_rd_data),
          .wr_en  (ram_push),
          .wr_addr(ram_wr_ptr_q),
          .wr_data(in_data)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_wr_ptr_q   <= {PTR_W{1'b0}};
          ram_rd_ptr_q   <= {PTR_W{1'b0}};
          ram_count_q    <= {COUNT_W{1'b0}};
          read_pending_q <= 1'b0;
          stage_count_q  <= 2'd0;
          out_valid_q    <= 1'b0;
        end else begin
          if (ram_push) begin
            if (ram_wr_ptr_q == RAM_LAST) begin
              ram_wr_ptr_q <= {PTR_W{1'b0}};
            end else begin
              ram_wr_ptr_q <= ram_wr_ptr_q + PTR_ONE;
            end
          end

          if (ram_read) begin
            if (ram_rd_ptr_q == RAM_LAST) begin
              ram_rd_ptr_q <= {PTR_W{1'b0}};
            end else begin
              ram_rd_ptr_q <= ram_rd_ptr_q + PTR_ONE;
            end
          end

          if (ram_push && !ram_read) begin
            ram_count_q <= ram_count_q + COUNT_ONE;
          end else if (ram_read && !ram_push) begin
            ram_count_q <= ram_count_q - COUNT_ONE;
          end

          read_pending_q <= ram_read;
          stage_count_q  <= stage_count_next;
          out_valid_q    <= (stage_count_next != 2'd0);
        end
      end

      // Arrivals fill the first free slot after the pop, the RAM word first.
      always @(posedge clk) begin
        if (stage_kept == 2'd0) begin
          out_data_q <= first_arrival;
        end else if (pop) begin
          out_data_q <= spare_data_q;
        end

        if (stage_kept == 2'd1) begin
          spare_data_q <= first_arrival;
        end else if (stage_kept == 2'd0) begin
          spare_data_q <= in_data;
        end
      end

    end
  endgenerate

endmodule

// Buffer accesses per port that waited for their bank, and reads that closely follow another
// port's write of the same word.

package hsl_tb_glb_wait_pkg;
  localparam int PORTS = 7;
  localparam int CLOSE_CYCLES = 16;

  longint reads[PORTS];
  longint writes[PORTS];
  longint delayed_reads[PORTS];
  longint delayed_writes[PORTS];
  longint close_reads[PORTS][PORTS];  // writer port, reader port

  function automatic void clear();
    foreach (reads[p]) begin
      reads[p] = 0;
      writes[p] = 0;
      delayed_reads[p] = 0;
      delayed_writes[p] = 0;
      foreach (close_reads[p][q]) close_reads[p][q] = 0;
    end
  endfunction
endpackage

module hsl_tb_glb_wait_probe #(
    parameter int PORTS  = 7,
    parameter int ADDR_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [       PORTS-1:0] req,
    input logic [       PORTS-1:0] we,
    input logic [PORTS*ADDR_W-1:0] addr,
    input logic [       PORTS-1:0] gnt
);
  bit waiting[PORTS];
  longint cycle;
  longint written_cycle[int];
  int written_port[int];

  always @(posedge clk)
    if (!rst_n) begin
      foreach (waiting[p]) waiting[p] = 0;
    end else begin
      cycle++;
      for (int p = 0; p < PORTS; p++) begin
        automatic int word = int'(addr[p*ADDR_W+:ADDR_W]);
        if (req[p] && !gnt[p]) waiting[p] = 1;
        if (!(req[p] && gnt[p])) continue;
        if (we[p]) begin
          hsl_tb_glb_wait_pkg::writes[p]++;
          if (waiting[p]) hsl_tb_glb_wait_pkg::delayed_writes[p]++;
          written_cycle[word] = cycle;
          written_port[word]  = p;
        end else begin
          hsl_tb_glb_wait_pkg::reads[p]++;
          if (waiting[p]) hsl_tb_glb_wait_pkg::delayed_reads[p]++;
          if (written_cycle.exists(word) && written_port[word] != p &&
              cycle - written_cycle[word] <= hsl_tb_glb_wait_pkg::CLOSE_CYCLES)
            hsl_tb_glb_wait_pkg::close_reads[written_port[word]][p]++;
        end
        waiting[p] = 0;
      end
    end
endmodule

bind hsl_glb hsl_tb_glb_wait_probe #(
    .PORTS (HSL_GLB_PORTS),
    .ADDR_W(HSL_GLB_ADDR_W)
) u_hsl_tb_glb_wait_probe (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .we   (port_write),
    .addr (addr),
    .gnt  (gnt)
);

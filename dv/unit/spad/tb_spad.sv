// Scratchpad bank schedule and ring allocation against a reference model.
`timescale 1ns / 1ps

interface spad_if #(
    parameter int ROWS    = 2,
    parameter int WALKERS = 1
) (
    input logic clk
);
  logic                 rst_n;
  logic [     ROWS-1:0] req;
  logic [     ROWS-1:0] we;
  logic [   5*ROWS-1:0] en;
  logic [  35*ROWS-1:0] addr;
  logic [1280*ROWS-1:0] wdata;
  logic [     ROWS-1:0] gnt;
  logic [     ROWS-1:0] rvalid;
  logic [1280*ROWS-1:0] rdata;
  logic [     ROWS-1:0] alloc_valid;
  logic [     ROWS-1:0] alloc_first;
  logic [   8*ROWS-1:0] alloc_words;
  logic [     ROWS-1:0] alloc_ready;
  logic [     ROWS-1:0] overflow;
  logic [   7*ROWS-1:0] alloc_base;
  logic [  WALKERS-1:0] tbk_req;
  logic [4*WALKERS-1:0] tbk_row;
  logic [3*WALKERS-1:0] tbk_region;
  logic [7*WALKERS-1:0] tbk_addr;
  logic [  WALKERS-1:0] tbk_rvalid;
  logic [256*WALKERS-1:0] tbk_rdata;
  logic [  WALKERS-1:0] free_valid;
  logic [4*WALKERS-1:0] free_row;
  logic [9*WALKERS-1:0] free_words;
  logic                 ring_wait;
endinterface

// Reference of one row: ring pointers, item words and the five banks.
class spad_row_model;
  int           head = 0;
  int           tail = 0;
  int           item_words = 0;
  logic [255:0] bank         [5][128];
  bit           written      [5][128];

  function int used();
    return head - tail;
  endfunction

  // Returns {ready, overflow} for an allocation request and applies it.
  function void alloc(bit first, int words, output bit ready, output bit over, output int base);
    int after;
    after = (first ? 0 : item_words) + words;
    over  = after > 128;
    ready = over || (used() + words <= 128);
    base  = head % 128;
    if (ready && !over) begin
      head += words;
      item_words = after;
    end
  endfunction

  function void free(int words);
    tail += words;
  endfunction
endclass

module tb_spad #(
    parameter int ROWS = 2
);
  timeunit 1ns; timeprecision 1ps;

  `include "hsl_defs.vh"

  localparam int WALKERS = (ROWS + 3) / 4;
  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  always #0.87 clk = !clk;

  spad_if #(
      .ROWS   (ROWS),
      .WALKERS(WALKERS)
  ) vif (
      .clk(clk)
  );

  hsl_spad #(
      .ROWS(ROWS)
  ) u_spad (
      .clk                 (clk),
      .rst_n               (vif.rst_n),
      .pea_spad_req        (vif.req),
      .pea_spad_we         (vif.we),
      .pea_spad_en         (vif.en),
      .pea_spad_addr       (vif.addr),
      .pea_spad_wdata      (vif.wdata),
      .spad_pea_gnt        (vif.gnt),
      .spad_pea_rvalid     (vif.rvalid),
      .spad_pea_rdata      (vif.rdata),
      .pea_spad_alloc_valid(vif.alloc_valid),
      .pea_spad_alloc_first(vif.alloc_first),
      .pea_spad_alloc_words(vif.alloc_words),
      .spad_pea_alloc_ready(vif.alloc_ready),
      .spad_pea_overflow   (vif.overflow),
      .spad_pea_alloc_base (vif.alloc_base),
      .tbk_spad_req        (vif.tbk_req),
      .tbk_spad_row        (vif.tbk_row),
      .tbk_spad_region     (vif.tbk_region),
      .tbk_spad_addr       (vif.tbk_addr),
      .spad_tbk_rvalid     (vif.tbk_rvalid),
      .spad_tbk_rdata      (vif.tbk_rdata),
      .tbk_spad_free_valid (vif.free_valid),
      .tbk_spad_free_row   (vif.free_row),
      .tbk_spad_free_words (vif.free_words),
      .spad_prf_ring_wait  (vif.ring_wait)
  );

  spad_row_model model[ROWS];
  int            errors = 0;
  int            checks = 0;
  int            stalls = 0;
  int            overflows = 0;
  int            full_waits = 0;
  int            first_waits = 0;
  int            tbk_reads = 0;
  int            tbk_back_to_back = 0;

  // Expected ring wait flag, registered one cycle after the request.
  bit            ring_wait_expect_q;
  bit            ring_wait_now;

  // Expected read data one cycle after each granted read.
  bit            row_read_q    [ROWS][5];
  logic [255:0]  row_expect_q  [ROWS][5];
  bit            row_known_q   [ROWS][5];

  // Traceback reads in flight, one entry per cycle and walker, oldest first.
  // A read issued in cycle t takes its row's banks in t+1.
  typedef struct {
    bit           valid;
    bit           known;
    logic [255:0] data;
  } tbk_read_t;

  tbk_read_t     tbk_flight    [WALKERS][$];
  bit            tbk_prev_req  [WALKERS];
  int            tbk_prev_row  [WALKERS];
  int            tbk_prev_region[WALKERS];
  int            tbk_prev_addr [WALKERS];

  // Frees reach the ring a cycle after they are issued.
  bit            free_prev     [WALKERS];
  int            free_prev_row [WALKERS];
  int            free_prev_words[WALKERS];

  // Per-row item state for the stimulus.
  int            item_live     [ROWS];
  int            item_alloc    [ROWS][$];
  bit            item_first    [ROWS];

  function void fail(string text);
    $display("FAIL: %s", text);
    errors++;
  endfunction

  function bit tbk_on_row(int row);
    for (int w = 0; w < WALKERS; w++) begin
      if (tbk_prev_req[w] && tbk_prev_row[w] == row) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    for (int r = 0; r < ROWS; r++) begin
      model[r] = new();
      item_first[r] = 1;
    end
    for (int w = 0; w < WALKERS; w++) begin
      tbk_prev_req[w] = 0;
      free_prev[w] = 0;
      for (int stage = 0; stage < HSL_SPAD_TBK_LAT - 1; stage++)
        tbk_flight[w].push_back('{valid: 0, known: 0, data: '0});
    end
    vif.rst_n       = 1'b0;
    vif.req         = '0;
    vif.we          = '0;
    vif.en          = '0;
    vif.addr        = '0;
    vif.wdata       = '0;
    vif.alloc_valid = '0;
    vif.alloc_first = '0;
    vif.alloc_words = '0;
    vif.tbk_req     = '0;
    vif.tbk_row     = '0;
    vif.tbk_region  = '0;
    vif.tbk_addr    = '0;
    vif.free_valid  = '0;
    vif.free_row    = '0;
    vif.free_words  = '0;
    repeat (4) @(posedge clk);
    vif.rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // CHECK THE CYCLE THAT JUST ENDED
      for (int r = 0; r < ROWS; r++) begin
        bit expect_gnt;
        expect_gnt = vif.req[r] && !tbk_on_row(r);
        checks++;
        if (vif.gnt[r] !== expect_gnt) fail($sformatf("row %0d grant %b", r, vif.gnt[r]));
        begin
          bit any_read;
          any_read = 0;
          for (int g = 0; g < 5; g++) any_read |= row_read_q[r][g];
          if (vif.rvalid[r] !== any_read) fail($sformatf("row %0d rvalid %b", r, vif.rvalid[r]));
        end
        for (int g = 0; g < 5; g++) begin
          if (row_read_q[r][g] && row_known_q[r][g] &&
              vif.rdata[(r*5+g)*256+:256] !== row_expect_q[r][g])
            fail($sformatf("row %0d region %0d read data", r, g));
        end
        if (vif.req[r] && !expect_gnt) stalls++;
      end
      for (int w = 0; w < WALKERS; w++) begin
        tbk_read_t oldest;
        oldest = tbk_flight[w].pop_front();
        if (vif.tbk_rvalid[w] !== oldest.valid) fail($sformatf("walker %0d rvalid", w));
        if (oldest.valid && oldest.known && vif.tbk_rdata[w*256+:256] !== oldest.data)
          fail($sformatf("walker %0d read data", w));
      end
      if (vif.ring_wait !== ring_wait_expect_q)
        fail($sformatf("ring wait %b, expected %b", vif.ring_wait, ring_wait_expect_q));

      // Traceback reads of the cycle before take the banks in this one, ahead
      // of the row's writes, which they hold off.
      for (int w = 0; w < WALKERS; w++) begin
        tbk_read_t read;
        read.valid = tbk_prev_req[w];
        read.known = 0;
        read.data  = '0;
        if (tbk_prev_req[w]) begin
          read.known = model[tbk_prev_row[w]].written[tbk_prev_region[w]][tbk_prev_addr[w]];
          read.data  = model[tbk_prev_row[w]].bank[tbk_prev_region[w]][tbk_prev_addr[w]];
          tbk_reads++;
        end
        tbk_flight[w].push_back(read);
        if (tbk_prev_req[w] && vif.tbk_req[w]) tbk_back_to_back++;
        tbk_prev_req[w]    = vif.tbk_req[w];
        tbk_prev_row[w]    = vif.tbk_row[w*4+:4];
        tbk_prev_region[w] = vif.tbk_region[w*3+:3];
        tbk_prev_addr[w]   = vif.tbk_addr[w*7+:7];
      end

      // Every enabled bank of a granted row is accessed in the same cycle.
      for (int r = 0; r < ROWS; r++) begin
        for (int g = 0; g < 5; g++) begin
          int ad;
          bit on;
          ad = vif.addr[(r*5+g)*7+:7];
          on = vif.gnt[r] && vif.en[r*5+g];
          row_read_q[r][g] = on && !vif.we[r];
          if (row_read_q[r][g]) begin
            row_known_q[r][g]  = model[r].written[g][ad];
            row_expect_q[r][g] = model[r].bank[g][ad];
          end
          if (on && vif.we[r]) begin
            model[r].bank[g][ad]    = vif.wdata[(r*5+g)*256+:256];
            model[r].written[g][ad] = 1;
          end
        end
      end

      // ALLOCATION AND FREE
      ring_wait_now = 0;
      for (int r = 0; r < ROWS; r++) begin
        if (vif.alloc_valid[r]) begin
          bit ready;
          bit over;
          int base;
          int words;
          words = vif.alloc_words[r*8+:8];
          model[r].alloc(vif.alloc_first[r], words, ready, over, base);
          if (vif.alloc_ready[r] !== ready || vif.overflow[r] !== over ||
              (ready && !over && vif.alloc_base[r*7+:7] !== base[6:0]))
            fail($sformatf("row %0d alloc ready %b ovf %b base %0d, expected %b %b %0d", r,
                           vif.alloc_ready[r], vif.overflow[r], vif.alloc_base[r*7+:7], ready,
                           over, base));
          if (!ready) full_waits++;
          if (!ready && vif.alloc_first[r]) ring_wait_now = 1;
          if (ready && !over) begin
            item_alloc[r].push_back(words);
            item_first[r] = 0;
          end
          if (over) overflows++;
        end
      end
      for (int w = 0; w < WALKERS; w++) begin
        if (free_prev[w]) model[free_prev_row[w]].free(free_prev_words[w]);
        free_prev[w]       = vif.free_valid[w];
        free_prev_row[w]   = vif.free_row[w*4+:4];
        free_prev_words[w] = vif.free_words[w*9+:9];
      end
      ring_wait_expect_q = ring_wait_now;
      if (ring_wait_now) first_waits++;

      // NEXT STIMULUS
      vif.free_valid <= '0;
      vif.alloc_valid <= '0;
      for (int r = 0; r < ROWS; r++) begin
        // A row holds its access until granted, as a PE row does.
        if (!vif.req[r] || vif.gnt[r]) begin
          bit write;
          write = $urandom_range(0, 2) == 0;
          vif.req[r] <= ($urandom_range(0, 3) != 0);
          vif.we[r]  <= write;
          vif.en[r*5+:5] <= $urandom_range(1, 31);
          for (int g = 0; g < 5; g++) begin
            vif.addr[(r*5+g)*7+:7] <= $urandom_range(0, 127);
            vif.wdata[(r*5+g)*256+:256] <= {$urandom, $urandom, $urandom, $urandom, $urandom,
                                            $urandom, $urandom, $urandom};
          end
        end
        if ($urandom_range(0, 5) == 0) begin
          vif.alloc_valid[r]       <= 1'b1;
          vif.alloc_first[r]       <= item_first[r];
          vif.alloc_words[r*8+:8]  <= ($urandom_range(0, 9) == 0) ? $urandom_range(40, 140) :
              $urandom_range(1, 12);
        end
        if ($urandom_range(0, 30) == 0) item_first[r] = 1;
      end

      // Each walker reads and frees rows of its own, as the dispatch rule
      // keeps two walkers off one row. A walker often stays on its row for
      // several reads in a row, as in a traceback step.
      begin
        int order[ROWS];
        int read_rows[WALKERS];
        bit taken[ROWS];
        int next;
        foreach (order[r]) order[r] = r;
        order.shuffle();
        foreach (taken[r]) taken[r] = 0;
        for (int w = 0; w < WALKERS; w++) begin
          read_rows[w] = -1;
          if (vif.tbk_req[w] && $urandom_range(0, 3) != 0) begin
            read_rows[w] = vif.tbk_row[w*4+:4];
            taken[read_rows[w]] = 1;
          end
        end
        next = 0;
        for (int w = 0; w < WALKERS; w++) begin
          if (read_rows[w] < 0) begin
            while (taken[order[next]]) next++;
            read_rows[w] = order[next];
            taken[order[next]] = 1;
          end
        end
        for (int w = 0; w < WALKERS; w++) begin
          vif.tbk_req[w] <= ($urandom_range(0, 2) == 0) || (vif.tbk_req[w] && $urandom_range(0, 1));
          vif.tbk_row[w*4+:4] <= read_rows[w];
          vif.tbk_region[w*3+:3] <= $urandom_range(0, 4);
          vif.tbk_addr[w*7+:7] <= $urandom_range(0, 127);
        end

        // Free the oldest live allocation of a row, as traceback would.
        order.shuffle();
        for (int w = 0; w < WALKERS; w++) begin
          int r;
          r = order[w];
          if (item_alloc[r].size() != 0 && $urandom_range(0, 3) == 0) begin
            vif.free_valid[w]       <= 1'b1;
            vif.free_row[w*4+:4]    <= r;
            vif.free_words[w*9+:9]  <= item_alloc[r].pop_front();
          end
        end
      end
    end

    $display("spad: %0d checks, %0d traceback reads (%0d back to back), %0d row stalls behind traceback, %0d ring-full waits (%0d cycles of a first allocation), %0d overflows",
             checks, tbk_reads, tbk_back_to_back, stalls, full_waits, first_waits, overflows);
    if (overflows == 0 || full_waits == 0 || first_waits == 0 || stalls == 0 ||
        tbk_back_to_back == 0)
      fail("stimulus missed a case");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(CYCLES * 2.0 + 1000.0);
    $display("FAIL: watchdog");
    $finish;
  end
endmodule

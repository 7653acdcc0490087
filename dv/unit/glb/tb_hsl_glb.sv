// Random traffic from the seven buffer ports against a reference memory.
`timescale 1ns / 1ps

localparam int GLB_PORTS = 7;

class glb_request;
  bit                  active;
  bit                  we;
  bit          [ 15:0] addr;
  bit          [255:0] wdata;
  int unsigned         waited;
endclass

// Reference memory, written at the grant and read at the grant.
class glb_model;
  bit [255:0] mem[bit [15:0]];

  function void write(bit [15:0] addr, bit [255:0] data);
    mem[addr] = data;
  endfunction

  function bit known(bit [15:0] addr);
    return mem.exists(addr);
  endfunction

  function bit [255:0] read(bit [15:0] addr);
    return mem[addr];
  endfunction
endclass

// One requester that holds its request until granted and stalls at random.
class glb_port_driver;
  int port;
  int row_w;
  int idle_pct = 30;
  int write_pct = 40;
  int hot_banks = 4;
  int rows_used = 16;
  bit scripted = 0;  // the directed cases set the request, and it ends at its grant
  glb_request cur;

  function new(int port, int row_w);
    this.port = port;
    this.row_w = row_w;
    cur = new();
  endfunction

  function bit [255:0] random_data();
    bit [255:0] data;
    for (int w = 0; w < 8; w++) data[w*32+:32] = $urandom;
    return data;
  endfunction

  function void next();
    int bank;
    int row;
    if ($urandom_range(99) < idle_pct) begin
      cur.active = 0;
      return;
    end
    bank = $urandom_range(hot_banks - 1);
    if ($urandom_range(9) == 0) bank = $urandom_range(31);
    row = $urandom_range(rows_used - 1);
    if ($urandom_range(19) == 0) row = $urandom_range((1 << row_w) - 1);
    cur.active = 1;
    cur.we = ($urandom_range(99) < write_pct);
    cur.addr = 16'((bank << row_w) | row);
    cur.wdata = random_data();
    cur.waited = 0;
  endfunction
endclass

// A granted read and the word the model held at its grant.
class glb_read;
  int         step;
  bit         known;
  bit [255:0] data;
endclass

class glb_phase;
  rand int unsigned idle_pct;
  rand int unsigned write_pct;
  rand int unsigned hot_banks;
  constraint c_phase {
    idle_pct inside {[0 : 80]};
    write_pct inside {[10 : 90]};
    hot_banks inside {[1 : 32]};
  }
endclass

module tb_hsl_glb #(
    parameter int GLB_ROW_W = 10
);
  `include "hsl_defs.vh"

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAX_WAIT = GLB_PORTS - 1;
  localparam int TRIALS = 24;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic [    GLB_PORTS-1:0] req;
  logic [    GLB_PORTS-1:0] we;
  logic [ GLB_PORTS*16-1:0] addr;
  logic [GLB_PORTS*256-1:0] wdata;
  logic [    GLB_PORTS-1:0] gnt;
  logic [    GLB_PORTS-1:0] rvalid;
  logic [GLB_PORTS*256-1:0] rdata;
  logic                     conflict;

  always #5 clk = ~clk;

  hsl_glb #(
      .GLB_ROW_W(GLB_ROW_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req             (req),
      .we              (we),
      .addr            (addr),
      .wdata           (wdata),
      .gnt             (gnt),
      .rvalid          (rvalid),
      .rdata           (rdata),
      .glb_prf_conflict(conflict)
  );

  glb_model model;
  glb_port_driver drivers[GLB_PORTS];
  glb_read in_flight[GLB_PORTS][$];
  int errors = 0;
  int cycle = 0;
  int steps = 0;
  int reads_checked = 0;
  int writes_done = 0;
  int conflicts = 0;
  int max_waited = 0;
  bit [GLB_PORTS-1:0] last_granted;
  bit [GLB_PORTS-1:0] last_returned;
  bit [255:0] last_rdata[GLB_PORTS];
  bit [15:0] last_writes[$];

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  function automatic int bank_of(bit [15:0] a);
    return int'(a >> GLB_ROW_W) & 31;
  endfunction

  task automatic drive_ports();
    for (int p = 0; p < GLB_PORTS; p++) begin
      req[p] = drivers[p].cur.active;
      we[p] = drivers[p].cur.we;
      addr[p*16+:16] = drivers[p].cur.addr;
      wdata[p*256+:256] = drivers[p].cur.wdata;
    end
  endtask

  // One cycle: drive at the falling edge, check just before the rising edge.
  task automatic step();
    bit [GLB_PORTS-1:0] granted;
    int bank_grants[32];
    @(negedge clk);
    drive_ports();
    #4;

    // Read data of the grants HSL_GLB_RD_LAT cycles back
    for (int p = 0; p < GLB_PORTS; p++) begin
      bit due;
      glb_read read;
      due = in_flight[p].size() != 0 && in_flight[p][0].step == steps - HSL_GLB_RD_LAT;
      last_returned[p] = rvalid[p];
      last_rdata[p] = rdata[p*256+:256];
      if (rvalid[p] !== due) begin
        $display("FAIL: port %0d rvalid %b, expected %b at cycle %0d", p, rvalid[p], due, cycle);
        errors++;
      end
      if (due) begin
        read = in_flight[p].pop_front();
        if (read.known && rdata[p*256+:256] !== read.data) begin
          $display("FAIL: port %0d read data mismatch at cycle %0d got %h exp %h", p, cycle,
                   rdata[p*256+:32], read.data[31:0]);
          errors++;
        end else if (read.known) begin
          reads_checked++;
        end
      end
    end

    // Grants of this cycle
    granted = gnt;
    last_granted = granted;
    foreach (bank_grants[b]) bank_grants[b] = 0;
    for (int p = 0; p < GLB_PORTS; p++) begin
      if (granted[p] && !req[p]) begin
        $display("FAIL: port %0d granted without a request", p);
        errors++;
      end
      if (granted[p]) bank_grants[bank_of(drivers[p].cur.addr)]++;
    end
    foreach (bank_grants[b]) begin
      if (bank_grants[b] > 1) begin
        $display("FAIL: bank %0d granted %0d times in one cycle", b, bank_grants[b]);
        errors++;
      end
    end
    if (conflict !== |(req & ~granted)) begin
      $display("FAIL: conflict flag %b at cycle %0d", conflict, cycle);
      errors++;
    end
    if (|(req & ~granted)) conflicts++;

    for (int p = 0; p < GLB_PORTS; p++) begin
      if (!drivers[p].cur.active) continue;
      if (!granted[p]) begin
        if (bank_grants[bank_of(drivers[p].cur.addr)] == 0) begin
          $display("FAIL: bank %0d idle while port %0d waits", bank_of(drivers[p].cur.addr), p);
          errors++;
        end
        drivers[p].cur.waited++;
        if (drivers[p].cur.waited > max_waited) max_waited = drivers[p].cur.waited;
        if (drivers[p].cur.waited > MAX_WAIT) begin
          $display("FAIL: port %0d waited %0d grants", p, drivers[p].cur.waited);
          errors++;
        end
      end
    end

    // Reads see the memory before this cycle's writes, which go to other banks.
    for (int p = 0; p < GLB_PORTS; p++) begin
      if (granted[p] && !drivers[p].cur.we) begin
        glb_read read = new();
        read.step  = steps;
        read.known = model.known(drivers[p].cur.addr);
        if (read.known) read.data = model.read(drivers[p].cur.addr);
        in_flight[p].push_back(read);
      end
    end
    last_writes.delete();
    for (int p = 0; p < GLB_PORTS; p++) begin
      if (granted[p] && drivers[p].cur.we) begin
        model.write(drivers[p].cur.addr, drivers[p].cur.wdata);
        last_writes.push_back(drivers[p].cur.addr);
        writes_done++;
      end
    end

    for (int p = 0; p < GLB_PORTS; p++) begin
      if (drivers[p].scripted) begin
        if (granted[p]) drivers[p].cur.active = 0;
      end else if (!drivers[p].cur.active || granted[p]) begin
        drivers[p].next();
      end
    end
    steps++;
  endtask

  // The cycle in progress completes first. Its writes may or may not reach
  // their banks before the reset, so the model forgets their words.
  task automatic apply_reset();
    if (rst_n === 1'b1) begin
      @(posedge clk);
      #1;
    end
    rst_n = 1'b0;
    req = '0;
    we = '0;
    addr = '0;
    wdata = '0;
    foreach (last_writes[w]) model.mem.delete(last_writes[w]);
    last_writes.delete();
    for (int p = 0; p < GLB_PORTS; p++) begin
      drivers[p].cur.active = 0;
      in_flight[p].delete();
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // HAND-OVER CASES
  // Ports 0 to 5 keep bank 0 busy with reads. Port 5 then writes a word and,
  // having just been served, waits behind the other five. Port 6 reads the word
  // in the cycle before the write's grant (read_after = 0) or in the cycle after
  // it (read_after = 1), and must see the old or the new word.
  task automatic hand_over(bit read_after);
    bit [15:0] word;
    bit [255:0] old_data;
    bit [255:0] new_data;
    bit [GLB_PORTS-1:0] served;
    int write_step;
    int read_step;
    int write_waited;

    word = 16'($urandom_range(15));
    if (!model.known(word)) begin
      drivers[6].scripted = 1;
      drivers[6].cur.active = 1;
      drivers[6].cur.we = 1;
      drivers[6].cur.addr = word;
      drivers[6].cur.wdata = '0;
      while (drivers[6].cur.active) step();
    end
    old_data = model.read(word);
    new_data = drivers[5].random_data();

    for (int p = 0; p < 6; p++) begin
      drivers[p].scripted  = 0;
      drivers[p].idle_pct  = 0;
      drivers[p].write_pct = 0;
      drivers[p].hot_banks = 1;
      drivers[p].rows_used = 1 << GLB_ROW_W;
    end
    repeat (12) step();
    do step(); while (!last_granted[5]);

    drivers[5].scripted = 1;
    drivers[5].cur.active = 1;
    drivers[5].cur.we = 1;
    drivers[5].cur.addr = word;
    drivers[5].cur.wdata = new_data;
    drivers[5].cur.waited = 0;
    served = '0;
    write_step = -1;
    read_step = -1;
    while (write_step < 0 || read_step < 0) begin
      if (!read_after && read_step < 0 && !drivers[6].cur.active && served[4:0] == '1) begin
        drivers[6].cur.active = 1;
        drivers[6].cur.we = 0;
        drivers[6].cur.addr = word;
      end
      if (read_after && write_step >= 0 && read_step < 0 && !drivers[6].cur.active) begin
        drivers[6].cur.active = 1;
        drivers[6].cur.we = 0;
        drivers[6].cur.addr = word;
      end
      write_waited = drivers[5].cur.waited;
      step();
      served |= last_granted;
      if (last_granted[5]) write_step = steps - 1;
      if (last_granted[6]) read_step = steps - 1;
    end
    drivers[5].scripted = 0;
    drivers[5].next();

    if (write_waited < 4) begin
      $display("FAIL: hand-over write waited %0d grants, expected at least 4", write_waited);
      errors++;
    end
    if (read_step != write_step + (read_after ? 1 : -1)) begin
      $display("FAIL: hand-over read granted at step %0d, write at %0d", read_step, write_step);
      errors++;
    end

    repeat (HSL_GLB_RD_LAT - 1 - (steps - 1 - read_step)) step();
    step();
    if (!last_returned[6]) begin
      $display("FAIL: hand-over read did not return");
      errors++;
    end else if (last_rdata[6] !== (read_after ? new_data : old_data)) begin
      $display("FAIL: hand-over read %s the write returned %h", read_after ? "after" : "before",
               last_rdata[6][31:0]);
      errors++;
    end
  endtask

  initial begin
    glb_phase phase;
    model = new();
    phase = new();
    for (int p = 0; p < GLB_PORTS; p++) drivers[p] = new(p, GLB_ROW_W);

    apply_reset();

    // ALL PORTS ON ONE BANK
    for (int p = 0; p < GLB_PORTS; p++) begin
      drivers[p].idle_pct  = 0;
      drivers[p].hot_banks = 1;
      drivers[p].next();
    end
    repeat (2000) step();

    // RANDOM PHASES
    repeat (12) begin
      if (!phase.randomize()) begin
        $display("FAIL: randomize");
        errors++;
      end
      for (int p = 0; p < GLB_PORTS; p++) begin
        drivers[p].idle_pct  = phase.idle_pct;
        drivers[p].write_pct = phase.write_pct;
        drivers[p].hot_banks = phase.hot_banks;
      end
      repeat (1500) step();
    end

    // HAND-OVERS BEHIND BANK CONFLICTS
    for (int p = 0; p < GLB_PORTS; p++) drivers[p].cur.active = 0;
    drivers[6].scripted = 1;
    repeat (HSL_GLB_RD_LAT + 1) step();
    repeat (TRIALS) begin
      hand_over(1'b1);
      hand_over(1'b0);
    end
    drivers[6].scripted = 0;
    for (int p = 0; p < GLB_PORTS; p++) drivers[p].rows_used = 16;

    // RESET UNDER TRAFFIC
    // Memory contents survive a reset, so the model is kept.
    apply_reset();
    for (int p = 0; p < GLB_PORTS; p++) begin
      drivers[p].idle_pct  = 10;
      drivers[p].hot_banks = 2;
      drivers[p].next();
    end
    repeat (2000) step();

    // ACCESS RIGHT AFTER A RESET
    apply_reset();
    for (int p = 0; p < GLB_PORTS; p++) begin
      drivers[p].idle_pct  = 0;
      drivers[p].hot_banks = 32;
      drivers[p].next();
    end
    repeat (200) step();
    for (int p = 0; p < GLB_PORTS; p++) drivers[p].idle_pct = 100;
    repeat (MAX_WAIT + HSL_GLB_RD_LAT + 2) step();

    if (reads_checked < 5000) begin
      $display("FAIL: only %0d reads checked", reads_checked);
      errors++;
    end
    if (dut.u_hsl_glb_chk.reads_compared < 5000) begin
      $display("FAIL: the checker compared only %0d reads", dut.u_hsl_glb_chk.reads_compared);
      errors++;
    end
    if (max_waited != MAX_WAIT) begin
      $display("FAIL: longest wait %0d grants, expected the bound %0d to be reached", max_waited,
               MAX_WAIT);
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS: tb_hsl_glb GLB_ROW_W=%0d, %0d reads checked, %0d writes, %0d conflict cycles",
          GLB_ROW_W,
          reads_checked,
          writes_done,
          conflicts
      );
    else $error("FAIL: tb_hsl_glb with %0d errors", errors);
    $finish;
  end
endmodule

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
// It reads or writes only in the directions its port carries.
class glb_port_driver;
  int port;
  int row_w;
  bit can_read;
  bit can_write;
  int idle_pct = 30;
  int write_pct = 40;
  int hot_banks = 4;
  int first_bank = 0;
  int rows_used = 16;
  int avoid_addr = -1;  // a word the random traffic leaves alone
  bit stray = 1;  // now and then a bank or row outside the hot ones
  bit scripted = 0;  // the directed cases set the request, and it ends at its grant
  glb_request cur;

  function new(int port, int row_w, bit can_read, bit can_write);
    this.port = port;
    this.row_w = row_w;
    this.can_read = can_read;
    this.can_write = can_write;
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
    bank = (first_bank + $urandom_range(hot_banks - 1)) % 32;
    if (stray && $urandom_range(9) == 0) bank = $urandom_range(31);
    row = $urandom_range(rows_used - 1);
    if (stray && $urandom_range(19) == 0) row = $urandom_range((1 << row_w) - 1);
    if (((bank << row_w) | row) == avoid_addr) row = (row + 1) % (1 << row_w);
    cur.active = 1;
    cur.we = can_write && (!can_read || $urandom_range(99) < write_pct);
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
  localparam int SPEC_RD_LAT = 5;  // grant to read word, as the specification states
  localparam int GROUP_BANKS = 8;

  // Directions of the ports, and each port's place in the buses of one direction
  localparam bit [GLB_PORTS-1:0] READS = 7'b1111110;
  localparam bit [GLB_PORTS-1:0] WRITES = 7'b1001001;
  localparam int READ_PORTS = 6;
  localparam int WRITE_PORTS = 3;
  localparam int BOTH_PORTS = 2;

  function automatic int place(bit [GLB_PORTS-1:0] mask, int port);
    int n = 0;
    for (int q = 0; q < port; q++) n += mask[q];
    return n;
  endfunction

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic [      GLB_PORTS-1:0] req;
  logic [     BOTH_PORTS-1:0] we;
  logic [   GLB_PORTS*16-1:0] addr;
  logic [WRITE_PORTS*256-1:0] wdata;
  logic [      GLB_PORTS-1:0] gnt;
  logic [     READ_PORTS-1:0] rvalid;
  logic [ READ_PORTS*256-1:0] rdata;
  logic                       conflict;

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
  int crossings = 0;
  int crossings_run = 0;
  bit [GLB_PORTS-1:0] last_granted;
  bit [GLB_PORTS-1:0] last_returned;
  bit [255:0] last_rdata[GLB_PORTS];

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

  function automatic int group_of(bit [15:0] a);
    return bank_of(a) / GROUP_BANKS;
  endfunction

  task automatic drive_ports();
    for (int p = 0; p < GLB_PORTS; p++) begin
      req[p] = drivers[p].cur.active;
      addr[p*16+:16] = drivers[p].cur.addr;
      if (WRITES[p]) wdata[place(WRITES, p)*256+:256] = drivers[p].cur.wdata;
      if (READS[p] && WRITES[p]) we[place(READS & WRITES, p)] = drivers[p].cur.we;
    end
  endtask

  // One cycle: drive at the falling edge, check just before the rising edge.
  task automatic step();
    bit [GLB_PORTS-1:0] granted;
    int bank_grants[32];
    @(negedge clk);
    drive_ports();
    #4;

    // Read data of the grants SPEC_RD_LAT cycles back
    for (int p = 0; p < GLB_PORTS; p++) begin
      bit due;
      bit returned;
      glb_read read;
      if (!READS[p]) continue;
      due = in_flight[p].size() != 0 && in_flight[p][0].step == steps - SPEC_RD_LAT;
      returned = rvalid[place(READS, p)];
      last_returned[p] = returned;
      last_rdata[p] = rdata[place(READS, p)*256+:256];
      if (returned !== due) begin
        $display("FAIL: port %0d rvalid %b, expected %b at cycle %0d", p, returned, due, cycle);
        errors++;
      end
      if (due) begin
        read = in_flight[p].pop_front();
        if (read.known && last_rdata[p] !== read.data) begin
          $display("FAIL: port %0d read data mismatch at cycle %0d got %h exp %h", p, cycle,
                   last_rdata[p][31:0], read.data[31:0]);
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
    for (int p = 0; p < GLB_PORTS; p++) begin
      if (granted[p] && drivers[p].cur.we) begin
        model.write(drivers[p].cur.addr, drivers[p].cur.wdata);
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

  // The cycle in progress completes first. The contents are undefined after
  // reset, so the model starts empty.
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
    model.mem.delete();
    for (int p = 0; p < GLB_PORTS; p++) begin
      drivers[p].cur.active = 0;
      in_flight[p].delete();
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // A scripted request of one port, taken at its grant
  task automatic script(int port, bit write, bit [15:0] word, bit [255:0] data);
    drivers[port].scripted = 1;
    drivers[port].cur.active = 1;
    drivers[port].cur.we = write;
    drivers[port].cur.addr = word;
    drivers[port].cur.wdata = data;
    drivers[port].cur.waited = 0;
  endtask

  // Requests already shown are held until their grant, and no new one follows.
  task automatic quiet_ports();
    bit busy;
    for (int p = 0; p < GLB_PORTS; p++) begin
      drivers[p].scripted = 0;
      drivers[p].idle_pct = 100;
    end
    do begin
      busy = 0;
      for (int p = 0; p < GLB_PORTS; p++) busy |= drivers[p].cur.active;
      if (busy) step();
    end while (busy);
  endtask

  task automatic expect_granted(bit [GLB_PORTS-1:0] ports, string what);
    if ((last_granted & ports) != ports) begin
      $display("FAIL: %s not granted at once (granted %b, wanted %b)", what, last_granted, ports);
      errors++;
    end
  endtask

  function automatic bit [15:0] word_in(int group, int row_span);
    int bank = group * GROUP_BANKS + $urandom_range(GROUP_BANKS - 1);
    return 16'((bank << GLB_ROW_W) | $urandom_range(row_span - 1));
  endfunction

  // HAND-OVER CASES
  // Five ports keep one bank busy. The writer then writes a word and, having
  // just been served, waits behind them. The reader reads the word in the
  // cycle before the write's grant (read_after = 0) or in the cycle after it
  // (read_after = 1), and must see the old or the new word.
  task automatic hand_over(int writer, int reader, bit read_after);
    bit [15:0] word;
    bit [255:0] old_data;
    bit [255:0] new_data;
    bit [GLB_PORTS-1:0] served;
    bit [GLB_PORTS-1:0] busy;
    int bank;
    int write_step;
    int read_step;
    int write_waited;

    bank = $urandom_range(31);
    word = 16'((bank << GLB_ROW_W) | $urandom_range(15));
    if (!model.known(word)) begin
      script(writer, 1'b1, word, '0);
      while (drivers[writer].cur.active) step();
    end
    old_data = model.read(word);
    new_data = drivers[writer].random_data();

    busy = '1;
    busy[writer] = 1'b0;
    busy[reader] = 1'b0;
    for (int p = 0; p < GLB_PORTS; p++) begin
      if (!busy[p]) continue;
      drivers[p].scripted   = 0;
      drivers[p].idle_pct   = 0;
      drivers[p].write_pct  = 0;
      drivers[p].hot_banks  = 1;
      drivers[p].first_bank = bank;
      drivers[p].rows_used  = 1 << GLB_ROW_W;
      drivers[p].avoid_addr = word;
      drivers[p].stray      = 0;
    end
    drivers[writer].scripted = 0;
    drivers[writer].idle_pct = 0;
    drivers[writer].write_pct = 0;
    drivers[writer].hot_banks = 1;
    drivers[writer].first_bank = bank;
    drivers[writer].rows_used = 1 << GLB_ROW_W;
    drivers[writer].avoid_addr = word;
    drivers[writer].stray = 0;
    repeat (12) step();
    do step(); while (!last_granted[writer]);

    script(writer, 1'b1, word, new_data);
    served = '0;
    write_step = -1;
    read_step = -1;
    while (write_step < 0 || read_step < 0) begin
      if (!read_after && read_step < 0 && !drivers[reader].cur.active &&
          (served & busy) == busy) begin
        script(reader, 1'b0, word, '0);
      end
      if (read_after && write_step >= 0 && read_step < 0 && !drivers[reader].cur.active) begin
        script(reader, 1'b0, word, '0);
      end
      write_waited = drivers[writer].cur.waited;
      step();
      served |= last_granted;
      if (last_granted[writer]) write_step = steps - 1;
      if (last_granted[reader]) read_step = steps - 1;
    end

    if (write_waited < 4) begin
      $display("FAIL: hand-over write waited %0d grants, expected at least 4", write_waited);
      errors++;
    end
    if (read_step != write_step + (read_after ? 1 : -1)) begin
      $display("FAIL: hand-over read granted at step %0d, write at %0d", read_step, write_step);
      errors++;
    end

    repeat (SPEC_RD_LAT - 1 - (steps - 1 - read_step)) step();
    step();
    if (!last_returned[reader]) begin
      $display("FAIL: hand-over read did not return");
      errors++;
    end else if (last_rdata[reader] !== (read_after ? new_data : old_data)) begin
      $display("FAIL: hand-over read %s the write returned %h", read_after ? "after" : "before",
               last_rdata[reader][31:0]);
      errors++;
    end
    quiet_ports();
  endtask

  // GROUP CROSSINGS
  // The reader reads a word of the writer's group in the cycle before the
  // write's grant, a word of another group in the cycle of the grant and the
  // written word in the cycle after it, then a word of a third group, so its
  // returns change group in every cycle. The writer writes in the cycle after
  // that to a fourth group while the reader reads the new word again.
  task automatic cross_groups(int writer, int reader);
    int group[4];
    bit [15:0] word;
    bit [15:0] other[3];
    bit [255:0] old_data;
    bit [255:0] new_data;
    bit [255:0] got[5];
    int first_read;

    group[0] = $urandom_range(3);
    for (int k = 1; k < 4; k++) group[k] = (group[0] + k) % 4;
    word = word_in(group[0], 16);
    for (int k = 0; k < 3; k++) other[k] = word_in(group[k+1], 16);
    old_data = drivers[writer].random_data();
    new_data = drivers[writer].random_data();

    quiet_ports();
    script(writer, 1'b1, word, old_data);
    step();
    for (int k = 0; k < 3; k++) begin
      script(writer, 1'b1, other[k], drivers[writer].random_data());
      step();
    end

    script(reader, 1'b0, word, '0);
    step();
    expect_granted(1 << reader, "first read");
    first_read = steps - 1;
    script(writer, 1'b1, word, new_data);
    script(reader, 1'b0, other[0], '0);
    step();
    expect_granted((1 << writer) | (1 << reader), "write and read of another group");
    script(reader, 1'b0, word, '0);
    step();
    expect_granted(1 << reader, "read after the write");
    script(reader, 1'b0, other[1], '0);
    step();
    expect_granted(1 << reader, "read of a third group");
    script(writer, 1'b1, other[2], drivers[writer].random_data());
    script(reader, 1'b0, word, '0);
    step();
    expect_granted((1 << writer) | (1 << reader), "read beside a write of a fourth group");
    quiet_ports();

    while (steps - 1 < first_read + SPEC_RD_LAT) step();
    for (int k = 0; k < 5; k++) begin
      if (!last_returned[reader]) begin
        $display("FAIL: group crossing read %0d of port %0d did not return", k, reader);
        errors++;
      end
      got[k] = last_rdata[reader];
      step();
    end
    if (got[0] !== old_data || got[2] !== new_data || got[4] !== new_data) begin
      $display("FAIL: group crossing from port %0d to port %0d read %h %h %h", writer, reader,
               got[0][31:0], got[2][31:0], got[4][31:0]);
      errors++;
    end else begin
      crossings++;
    end
  endtask

  initial begin
    glb_phase phase;
    model = new();
    phase = new();
    for (int p = 0; p < GLB_PORTS; p++) drivers[p] = new(p, GLB_ROW_W, READS[p], WRITES[p]);

    if (HSL_GLB_RD_LAT != SPEC_RD_LAT) begin
      $display("FAIL: HSL_GLB_RD_LAT is %0d, the specification states %0d", HSL_GLB_RD_LAT,
               SPEC_RD_LAT);
      errors++;
    end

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
        drivers[p].idle_pct   = phase.idle_pct;
        drivers[p].write_pct  = phase.write_pct;
        drivers[p].hot_banks  = phase.hot_banks;
        drivers[p].first_bank = $urandom_range(31);
      end
      repeat (1500) step();
    end

    // HAND-OVERS BEHIND BANK CONFLICTS
    quiet_ports();
    repeat (SPEC_RD_LAT + 1) step();
    repeat (TRIALS / 3) begin
      for (int writer = 0; writer < GLB_PORTS; writer++) begin
        int reader;
        if (!WRITES[writer]) continue;
        do reader = $urandom_range(GLB_PORTS - 1); while (reader == writer || !READS[reader]);
        hand_over(writer, reader, 1'b1);
        hand_over(writer, reader, 1'b0);
      end
    end

    // WRITES AND READS ACROSS GROUPS
    for (int writer = 0; writer < GLB_PORTS; writer++) begin
      for (int reader = 0; reader < GLB_PORTS; reader++) begin
        if (!WRITES[writer] || !READS[reader] || reader == writer) continue;
        repeat (2) cross_groups(writer, reader);
        crossings_run += 2;
      end
    end
    for (int p = 0; p < GLB_PORTS; p++) begin
      drivers[p].rows_used  = 16;
      drivers[p].first_bank = 0;
      drivers[p].avoid_addr = -1;
      drivers[p].stray      = 1;
    end

    // RESET UNDER TRAFFIC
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
    repeat (MAX_WAIT + SPEC_RD_LAT + 2) step();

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
    if (crossings_run < 32 || crossings != crossings_run) begin
      $display("FAIL: %0d of %0d group crossings passed", crossings, crossings_run);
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

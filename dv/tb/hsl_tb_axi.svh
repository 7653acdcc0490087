// ==========================================================================
// AXI4 MEMORY MODEL
// ==========================================================================

class hsl_tb_axi_burst;
  bit [3:0] id;
  longint address;
  int len;  // beats minus one
  int beat;
  longint due;
  bit [1:0] resp;
  bit held;  // kept back until the test releases it
endclass

class hsl_tb_error_range;
  longint lo;  // first byte
  longint hi;  // byte past the range
  bit [1:0] resp;
  bit on_read;
  bit on_write;
endclass

// Memory slave with random latency, backpressure on every channel, responses
// out of order across IDs (beat by beat for reads) and error injection.
class hsl_tb_axi_slave;
  virtual hsl_axi_if vif;
  hsl_tb_mem mem;
  hsl_tb_random random;

  // KNOBS
  int min_latency = 1;
  int max_latency = 40;
  int ready_percent = 70;
  int valid_percent = 80;
  bit interleave = 1;
  hsl_tb_error_range error_ranges[$];
  longint hold_byte = -1;  // the first read burst that covers this byte waits for release_hold()
  longint watch_lo = -1;  // read bursts that start in [watch_lo, watch_hi) are logged as they end
  longint watch_hi = -1;

  // STATE
  longint cycle;
  hsl_tb_axi_burst reads[$];
  hsl_tb_axi_burst writes[$];
  hsl_tb_axi_burst responses[$];
  bit [255:0] wdata_queue[$];
  bit [31:0] wstrb_queue[$];
  bit wlast_queue[$];
  hsl_tb_axi_burst r_shown;
  hsl_tb_axi_burst b_shown;
  hsl_tb_axi_burst hold_burst;
  longint watched_address[$];  // start of every watched burst, in the order of its last beat
  longint watched_cycle[$];  // cycle of that last beat
  int watched_beats;

  // STATISTICS
  int read_bursts;
  int write_bursts;
  int reordered;
  int error_responses;

  function new(virtual hsl_axi_if vif, hsl_tb_mem mem, hsl_tb_random random);
    this.vif = vif;
    this.mem = mem;
    this.random = random;
  endfunction

  function void fixed_latency(int cycles);
    min_latency = cycles;
    max_latency = cycles;
  endfunction

  function void add_error(longint lo, longint hi, bit [1:0] resp, bit on_read, bit on_write);
    hsl_tb_error_range range = new();
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    error_ranges.push_back(range);
  endfunction

  function bit [1:0] error_at(longint address, bit write);
    foreach (error_ranges[n])
    if (address >= error_ranges[n].lo && address < error_ranges[n].hi
          && (write ? error_ranges[n].on_write : error_ranges[n].on_read))
      return error_ranges[n].resp;
    return 2'b00;
  endfunction

  function int latency();
    return random.range(min_latency, max_latency);
  endfunction

  function void release_hold();
    if (hold_burst == null) return;
    hold_burst.held = 0;
    hold_burst.due  = cycle + latency();
  endfunction

  function void drop_all();
    reads.delete();
    writes.delete();
    responses.delete();
    wdata_queue.delete();
    wstrb_queue.delete();
    wlast_queue.delete();
    r_shown = null;
    b_shown = null;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      tick();
    end
  endtask

  function void drive_idle();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
  endfunction

  function void tick();
    if (!vif.rst_n) begin
      drop_all();
      drive_idle();
      return;
    end
    cycle++;
    sample ();
    complete_writes();
    drive();
  endfunction

  // HANDSHAKES OF THE LAST CYCLE
  function void sample ();
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      hsl_tb_axi_burst burst = new();
      burst.id = vif.arid;
      burst.address = vif.araddr;
      burst.len = vif.arlen;
      burst.due = cycle + latency();
      if (hold_byte >= 0 && hold_burst == null && hold_byte >= burst.address
          && hold_byte < burst.address + 32 * (burst.len + 1)) begin
        burst.held = 1;
        hold_burst = burst;
      end
      reads.push_back(burst);
      read_bursts++;
    end
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      r_shown.beat++;
      if (r_shown.beat > r_shown.len && r_shown.address >= watch_lo && r_shown.address < watch_hi)
      begin
        watched_address.push_back(r_shown.address);
        watched_cycle.push_back(cycle);
        watched_beats += r_shown.len + 1;
      end
      if (r_shown.beat > r_shown.len)
        foreach (reads[n])
        if (reads[n] == r_shown) begin
          reads.delete(n);
          break;
        end
      r_shown = null;
    end
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      hsl_tb_axi_burst burst = new();
      burst.id = vif.awid;
      burst.address = vif.awaddr;
      burst.len = vif.awlen;
      writes.push_back(burst);
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      wdata_queue.push_back(vif.wdata);
      wstrb_queue.push_back(vif.wstrb);
      wlast_queue.push_back(vif.wlast);
    end
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      foreach (responses[n])
      if (responses[n] == b_shown) begin
        responses.delete(n);
        break;
      end
      b_shown = null;
    end
  endfunction

  // A write burst is applied once its address and every data beat are in.
  function void complete_writes();
    while (writes.size() > 0 && wdata_queue.size() > writes[0].len) begin
      hsl_tb_axi_burst burst = writes.pop_front();
      bit [1:0] resp = 2'b00;
      for (int n = 0; n <= burst.len; n++)
      if (resp == 2'b00) resp = error_at(burst.address + 32 * n, 1);
      for (int n = 0; n <= burst.len; n++) begin
        bit [255:0] data = wdata_queue.pop_front();
        bit [31:0] strobes = wstrb_queue.pop_front();
        bit last = wlast_queue.pop_front();
        hsl_tb_log::check(last == (n == burst.len), $sformatf(
                          "axi: wlast %0d on beat %0d of a %0d-beat burst at %h",
                          last,
                          n,
                          burst.len + 1,
                          burst.address
                          ));
        if (resp == 2'b00) mem.write_word(burst.address + 32 * n, data, strobes);
      end
      burst.resp = resp;
      burst.due  = cycle + latency();
      responses.push_back(burst);
      write_bursts++;
    end
  endfunction

  // Oldest due burst of each ID; returns how many there are.
  function void eligible(hsl_tb_axi_burst queue[$], ref hsl_tb_axi_burst picks[$]);
    bit [15:0] seen = '0;
    picks.delete();
    foreach (queue[n]) begin
      if (seen[queue[n].id]) continue;
      seen[queue[n].id] = 1'b1;
      if (queue[n].due <= cycle && !queue[n].held) picks.push_back(queue[n]);
    end
  endfunction

  function void drive();
    hsl_tb_axi_burst picks[$];

    vif.arready <= random.chance(ready_percent);
    vif.awready <= random.chance(ready_percent);
    vif.wready  <= random.chance(ready_percent);

    // R
    if (r_shown == null) begin
      eligible(reads, picks);
      if (!interleave) foreach (picks[n]) if (picks[n].beat > 0) picks = '{picks[n]};
      if (picks.size() > 0 && random.chance(valid_percent)) begin
        hsl_tb_axi_burst burst = picks[random.below(picks.size())];
        longint address = burst.address + 32 * burst.beat;
        bit [1:0] resp = error_at(address, 0);
        if (burst != reads[0]) reordered++;
        if (resp != 2'b00) error_responses++;
        r_shown = burst;
        vif.rvalid <= 1'b1;
        vif.rid    <= burst.id;
        vif.rdata  <= mem.read_word(address);
        vif.rresp  <= resp;
        vif.rlast  <= (burst.beat == burst.len);
      end else vif.rvalid <= 1'b0;
    end

    // B
    if (b_shown == null) begin
      eligible(responses, picks);
      if (picks.size() > 0 && random.chance(valid_percent)) begin
        hsl_tb_axi_burst burst = picks[random.below(picks.size())];
        if (burst != responses[0]) reordered++;
        if (burst.resp != 2'b00) error_responses++;
        b_shown = burst;
        vif.bvalid <= 1'b1;
        vif.bid    <= burst.id;
        vif.bresp  <= burst.resp;
      end else vif.bvalid <= 1'b0;
    end
  endfunction
endclass

// ==========================================================================
// AXI4 MONITOR
// ==========================================================================

class hsl_tb_class_range;
  longint lo;
  longint hi;
  int request_class;
endclass

// One write burst as seen at the port, with the cycles of its AW and B.
class hsl_tb_write_event;
  longint address;
  int beats;
  longint offer_cycle;  // first cycle with awvalid high for this burst
  longint aw_cycle;
  longint b_cycle;
  bit [1:0] resp;
endclass

// One read burst, from the first cycle its AR was offered to its last beat.
class hsl_tb_read_event;
  longint address;
  int beats;
  longint offer_cycle;
  longint ar_cycle;
  longint last_cycle;  // -1 until the last beat arrives
endclass

// One register write, with the cycle of its B handshake.
class hsl_tb_register_write;
  bit [11:0] address;
  bit [31:0] data;
  longint b_cycle;
endclass

// Counts the bytes of every beat per request class, found by address range,
// and keeps the write bursts and register writes in order for the ordering
// checks. With log_reads set it also keeps every read burst.
class hsl_tb_axi_monitor;
  localparam int CLASSES = 10;
  virtual hsl_axi_if vif;
  virtual hsl_axil_if axil;  // register port, for the register write log
  hsl_tb_class_range ranges[$];
  longint read_bytes[CLASSES];
  longint write_bytes[CLASSES];
  longint unknown_bytes;
  longint cycle;
  hsl_tb_write_event write_events[$];
  hsl_tb_write_event awaiting_b[16][$];
  longint read_address[16][$];
  int read_beat[16];
  hsl_tb_write_event w_pending[$];
  int w_beats_early;
  int w_beat_in_burst;
  longint aw_offered = -1;  // first cycle of the AW now offered, -1 while none is
  longint ar_offered = -1;
  bit log_reads;
  hsl_tb_read_event read_events[$];
  hsl_tb_read_event read_open[16][$];
  hsl_tb_register_write register_writes[$];
  bit [11:0] register_address;
  bit [31:0] register_data;

  function new(virtual hsl_axi_if vif, virtual hsl_axil_if axil = null);
    this.vif  = vif;
    this.axil = axil;
  endfunction

  function void add_range(longint lo, longint bytes, int request_class);
    hsl_tb_class_range range = new();
    range.lo = lo;
    range.hi = lo + bytes;
    range.request_class = request_class;
    ranges.push_front(range);
  endfunction

  function int class_of(longint address);
    foreach (ranges[n])
    if (address >= ranges[n].lo && address < ranges[n].hi) return ranges[n].request_class;
    return 0;
  endfunction

  function void count(longint address, bit write);
    int request_class = class_of(address);
    if (request_class == 0) unknown_bytes += 32;
    if (write) write_bytes[request_class] += 32;
    else read_bytes[request_class] += 32;
  endfunction

  function longint total(int request_class);
    return read_bytes[request_class] + write_bytes[request_class];
  endfunction

  function void clear_counts();
    foreach (read_bytes[n]) begin
      read_bytes[n]  = 0;
      write_bytes[n] = 0;
    end
    unknown_bytes = 0;
  endfunction

  function void drop_open();
    for (int n = 0; n < 16; n++) begin
      awaiting_b[n].delete();
      read_address[n].delete();
      read_open[n].delete();
      read_beat[n] = 0;
    end
    w_pending.delete();
    w_beats_early   = 0;
    w_beat_in_burst = 0;
    aw_offered      = -1;
    ar_offered      = -1;
  endfunction

  // Cycle of the B of the last register write to the address, or -1.
  function longint register_b(bit [11:0] address);
    for (int n = register_writes.size() - 1; n >= 0; n--)
    if (register_writes[n].address == address) return register_writes[n].b_cycle;
    return -1;
  endfunction

  // The register port runs in the same reset as the memory port.
  function void sample_registers();
    if (axil == null) return;
    if (axil.awvalid === 1'b1 && axil.awready === 1'b1) register_address = axil.awaddr;
    if (axil.wvalid === 1'b1 && axil.wready === 1'b1) register_data = axil.wdata;
    if (axil.bvalid === 1'b1 && axil.bready === 1'b1) begin
      hsl_tb_register_write entry = new();
      entry.address = register_address;
      entry.data = register_data;
      entry.b_cycle = cycle;
      register_writes.push_back(entry);
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        drop_open();
        continue;
      end
      cycle++;
      sample_registers();
      if (vif.arvalid === 1'b1 && ar_offered < 0) ar_offered = cycle;
      if (vif.awvalid === 1'b1 && aw_offered < 0) aw_offered = cycle;
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        read_address[vif.arid].push_back(vif.araddr);
        if (log_reads) begin
          hsl_tb_read_event read_entry = new();
          read_entry.address = vif.araddr;
          read_entry.beats = vif.arlen + 1;
          read_entry.offer_cycle = ar_offered;
          read_entry.ar_cycle = cycle;
          read_entry.last_cycle = -1;
          read_events.push_back(read_entry);
          read_open[vif.arid].push_back(read_entry);
        end
        ar_offered = -1;
      end
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
        if (read_address[vif.rid].size() == 0)
          hsl_tb_log::fail($sformatf("axi: R beat on idle ID %0d", vif.rid));
        else begin
          count(read_address[vif.rid][0] + 32 * read_beat[vif.rid], 0);
          read_beat[vif.rid]++;
          if (vif.rlast) begin
            void'(read_address[vif.rid].pop_front());
            read_beat[vif.rid] = 0;
            if (read_open[vif.rid].size() > 0) begin
              hsl_tb_read_event read_entry = read_open[vif.rid].pop_front();
              read_entry.last_cycle = cycle;
            end
          end
        end
      end
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        hsl_tb_write_event event_entry = new();
        event_entry.address = vif.awaddr;
        event_entry.beats = vif.awlen + 1;
        event_entry.offer_cycle = aw_offered;
        event_entry.aw_cycle = cycle;
        aw_offered = -1;
        event_entry.b_cycle = -1;
        write_events.push_back(event_entry);
        awaiting_b[vif.awid].push_back(event_entry);
        w_pending.push_back(event_entry);
        while (w_beats_early > 0 && w_pending.size() > 0) begin
          count(w_pending[0].address + 32 * w_beat_in_burst, 1);
          w_beats_early--;
          w_beat_in_burst++;
          if (w_beat_in_burst == w_pending[0].beats) begin
            void'(w_pending.pop_front());
            w_beat_in_burst = 0;
          end
        end
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        if (w_pending.size() == 0) w_beats_early++;
        else begin
          count(w_pending[0].address + 32 * w_beat_in_burst, 1);
          w_beat_in_burst++;
          if (w_beat_in_burst == w_pending[0].beats) begin
            void'(w_pending.pop_front());
            w_beat_in_burst = 0;
          end
        end
      end
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
        if (awaiting_b[vif.bid].size() == 0)
          hsl_tb_log::fail($sformatf("axi: B on idle ID %0d", vif.bid));
        else begin
          hsl_tb_write_event event_entry = awaiting_b[vif.bid].pop_front();
          event_entry.b_cycle = cycle;
          event_entry.resp = vif.bresp;
        end
      end
    end
  endtask
endclass

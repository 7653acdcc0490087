// Memory, buffer and client models with the scoreboard for the hsl_dma testbench.

interface hsl_dma_if (
    input logic clk
);
  logic         rst_n;
  // AXI4
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
  // CLIENTS
  logic [  3:0] rd_req_valid;
  logic [  3:0] rd_req_ready;
  logic [359:0] rd_req;
  logic [  1:0] rd_valid;
  logic [  1:0] rd_ready;
  logic [255:0] rd_data;
  logic [  1:0] rd_resp;
  logic         rd_last;
  logic [  3:0] rd_tag;
  logic [  1:0] rd_done_valid;
  logic [  1:0] rd_done_ready;
  logic [ 11:0] rd_done;
  logic [  1:0] wr_req_valid;
  logic [  1:0] wr_req_ready;
  logic [179:0] wr_req;
  logic [255:0] wr_inline_data;
  logic [  1:0] wr_done_valid;
  logic [  1:0] wr_done_ready;
  logic [ 11:0] wr_done;
  // GLOBAL BUFFER
  logic         fill_req;
  logic         fill_we;
  logic [ 15:0] fill_addr;
  logic [255:0] fill_wdata;
  logic         fill_gnt;
  logic         src_req;
  logic         src_we;
  logic [ 15:0] src_addr;
  logic [255:0] src_wdata;
  logic         src_gnt;
  logic         src_rvalid;
  logic [255:0] src_rdata;
  // PERFORMANCE
  logic         prf_rd_beat;
  logic [  3:0] prf_rd_class;
  logic         prf_wr_beat;
  logic [  3:0] prf_wr_class;
endinterface

package tb_hsl_dma_pkg;
  `include "hsl_defs.vh"

  // CONTENT FUNCTIONS
  // Memory and buffer contents and the injected errors are functions of the
  // address, so the scoreboard predicts them without looking at the design.
  class dma_content;
    static int unsigned err_permille = 0;
    static longint unsigned salt = 64'h5DEECE66D;

    static function longint unsigned mix(longint unsigned x);
      longint unsigned z;
      z = x + 64'h9E3779B97F4A7C15;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      return z ^ (z >> 31);
    endfunction

    static function logic [255:0] mem_word(longint unsigned beat);
      logic [255:0] word;
      for (int i = 0; i < 4; i++) word[i*64+:64] = mix((beat << 2) + i + salt);
      return word;
    endfunction

    static function logic [255:0] glb_word(int unsigned glb_addr);
      logic [255:0] word;
      for (int i = 0; i < 4; i++) word[i*64+:64] = mix({32'hA5A5_0000, glb_addr} * 4 + i);
      return word;
    endfunction

    // Reads and writes draw their errors from different hashes. An error B
    // on a completion write halts the write engine until reset, so write
    // errors are drawn only in the record client's range.
    static function logic [1:0] resp_of(longint unsigned beat, bit write);
      longint unsigned h;
      if (err_permille == 0) return 2'b00;
      if (write && beat < (64'h20_0000_0000 >> 5)) return 2'b00;
      h = mix(beat ^ (write ? 64'h1234_5678_9ABC : 64'h0FED_CBA9_8765) ^ salt);
      if ((h % 1000) >= err_permille) return 2'b00;
      return h[40] ? 2'b11 : 2'b10;
    endfunction

    static function logic [1:0] worst(logic [1:0] a, logic [1:0] b);
      return (a > b) ? a : b;
    endfunction
  endclass

  // TEST KNOBS
  class dma_knobs;
    rand int unsigned lat_min;
    rand int unsigned lat_max;
    rand int unsigned ar_ready_pct;
    rand int unsigned aw_ready_pct;
    rand int unsigned w_ready_pct;
    rand int unsigned r_gap_pct;
    rand int unsigned b_gap_pct;
    rand int unsigned fill_gnt_pct;
    rand int unsigned src_gnt_pct;
    rand int unsigned client_ready_pct;
    rand int unsigned req_gap_pct;
    bit fixed_latency = 0;
    bit interleave = 1;

    constraint c_knobs {
      lat_min inside {[1 : 40]};
      lat_max inside {[lat_min : 200]};
      ar_ready_pct inside {[30 : 100]};
      aw_ready_pct inside {[30 : 100]};
      w_ready_pct inside {[30 : 100]};
      r_gap_pct inside {[0 : 50]};
      b_gap_pct inside {[0 : 50]};
      fill_gnt_pct inside {[30 : 100]};
      src_gnt_pct inside {[30 : 100]};
      client_ready_pct inside {[30 : 100]};
      req_gap_pct inside {[0 : 80]};
    }

    function void set_ideal(int unsigned latency);
      lat_min = latency;
      lat_max = latency;
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      r_gap_pct = 0;
      b_gap_pct = 0;
      fill_gnt_pct = 100;
      src_gnt_pct = 100;
      client_ready_pct = 100;
      req_gap_pct = 0;
      fixed_latency = 1;
      interleave = 0;
    endfunction
  endclass

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // ONE CLIENT REQUEST
  class dma_req;
    int                      client;
    bit                      write;
    longint unsigned         addr;
    int unsigned             beats;
    bit              [  3:0] tag;
    bit              [  3:0] cls;
    bit              [  1:0] jslot;
    int unsigned             glb;
    logic            [255:0] inline_data;
    int unsigned             done_beats;  // beats delivered or written so far
    time                     last_fill_time;  // sampling time of the last fill write grant
    logic            [  1:0] worst;

    function logic [89:0] pack();
      logic [89:0] bits;
      bits = '0;
      bits[39:0] = addr[39:0];
      bits[63:40] = 24'(beats * 32);
      bits[67:64] = cls;
      bits[69:68] = jslot;
      bits[73:70] = tag;
      bits[89:74] = glb[15:0];
      return bits;
    endfunction

    function longint unsigned first_beat();
      return addr >> 5;
    endfunction

    // The expected data of beat i of this request.
    function logic [255:0] beat_data(int unsigned i);
      if (write && client == 0) return inline_data;
      if (write) return dma_content::glb_word((glb + i) & 16'h7FFF);
      return dma_content::mem_word(first_beat() + i);
    endfunction

    function logic [1:0] expected_worst();
      logic [1:0] resp = 2'b00;
      for (int unsigned i = 0; i < beats; i++)
      resp = dma_content::worst(resp, dma_content::resp_of(first_beat() + i, write));
      return resp;
    endfunction

    function string name();
      return $sformatf("%s%0d tag %0d addr %h beats %0d", write ? "wr" : "rd", client, tag, addr,
                       beats);
    endfunction
  endclass

  // SCOREBOARD
  class dma_scoreboard;
    dma_req              rd_q                     [4][$];
    dma_req              wr_q                     [2][$];
    int                  errors                           = 0;
    int                  rd_beats                         = 0;
    int                  fill_beats                       = 0;
    int                  rd_requests_done                 = 0;
    int                  wr_requests_done                 = 0;
    int                  error_requests                   = 0;
    // memory side, filled by the memory model
    logic        [255:0] wmem[longint unsigned];
    int unsigned         wcount[longint unsigned];
    bit                  bdone[longint unsigned];

    function void fail(string text);
      errors++;
      if (errors <= 20) $display("FAIL: %s", text);
    endfunction

    function void accept(dma_req req);
      req.done_beats = 0;
      req.worst = 2'b00;
      if (req.write) wr_q[req.client].push_back(req);
      else rd_q[req.client].push_back(req);
    endfunction

    function int outstanding();
      int count = 0;
      foreach (rd_q[c]) count += rd_q[c].size();
      foreach (wr_q[c]) count += wr_q[c].size();
      return count;
    endfunction

    // A beat on rd_data for data client c.
    function void data_beat(int c, logic [255:0] data, logic [1:0] resp, bit last, logic [3:0] tag);
      dma_req req;
      longint unsigned beat;
      if (rd_q[c].size() == 0) begin
        fail($sformatf("rd%0d beat with no request", c));
        return;
      end
      req  = rd_q[c][0];
      beat = req.first_beat() + req.done_beats;
      rd_beats++;
      if (data !== dma_content::mem_word(beat))
        fail($sformatf("%s beat %0d data mismatch", req.name(), req.done_beats));
      if (resp !== dma_content::resp_of(beat, 0))
        fail($sformatf(
             "%s beat %0d resp %0d, expected %0d",
             req.name(),
             req.done_beats,
             resp,
             dma_content::resp_of(
                 beat, 0
             )
             ));
      if (tag !== req.tag) fail($sformatf("%s beat tag %0d", req.name(), tag));
      req.done_beats++;
      if (last !== (req.done_beats == req.beats))
        fail($sformatf("%s last %0d at beat %0d", req.name(), last, req.done_beats - 1));
      if (req.done_beats == req.beats) begin
        void'(rd_q[c].pop_front());
        rd_requests_done++;
        if (req.expected_worst() != 0) error_requests++;
      end
    endfunction

    // A granted fill write. Client 2 fills the lower half of the buffer
    // address range used by the test and client 3 the upper half. The next
    // request of a client can write before the done of the one ahead of it
    // is taken, so the write belongs to the oldest request still short of
    // beats.
    function void fill_write(int unsigned glb_addr, logic [255:0] data);
      int c = (glb_addr >= 16'h4000) ? 3 : 2;
      int index = 0;
      dma_req req;
      if (rd_q[c].size() == 0) begin
        fail($sformatf("fill write at %h with no rd%0d request", glb_addr, c));
        return;
      end
      while (index < rd_q[c].size() - 1 && rd_q[c][index].done_beats >= rd_q[c][index].beats)
        index++;
      req = rd_q[c][index];
      fill_beats++;
      if (req.done_beats >= req.beats) begin
        fail($sformatf("%s extra fill write at %h", req.name(), glb_addr));
        return;
      end
      if (glb_addr != ((req.glb + req.done_beats) & 16'h7FFF))
        fail($sformatf(
             "%s beat %0d written at %h, expected %h",
             req.name(),
             req.done_beats,
             glb_addr,
             (req.glb + req.done_beats) & 16'h7FFF
             ));
      if (data !== req.beat_data(req.done_beats))
        fail($sformatf("%s fill beat %0d data mismatch", req.name(), req.done_beats));
      req.worst =
          dma_content::worst(req.worst, dma_content::resp_of(req.first_beat() + req.done_beats, 0));
      req.done_beats++;
      req.last_fill_time = $time;
    endfunction

    function void check_done(dma_req req, logic [11:0] done);
      if (done[3:0] !== req.tag) fail($sformatf("%s done tag %0d", req.name(), done[3:0]));
      if (done[5:4] !== req.expected_worst())
        fail($sformatf("%s done resp %0d, expected %0d", req.name(), done[5:4], req.expected_worst()
             ));
      if (done[9:6] !== req.cls) fail($sformatf("%s done class %0d", req.name(), done[9:6]));
      if (done[11:10] !== req.jslot) fail($sformatf("%s done slot %0d", req.name(), done[11:10]));
      if (req.expected_worst() != 0) error_requests++;
    endfunction

    function void rd_done(int c, logic [11:0] done);
      dma_req req;
      if (rd_q[c].size() == 0) begin
        fail($sformatf("rd%0d done with no request", c));
        return;
      end
      req = rd_q[c].pop_front();
      if (req.done_beats != req.beats)
        fail($sformatf("%s done after %0d beats", req.name(), req.done_beats));
      else if (req.last_fill_time == $time)
        fail($sformatf("%s done in the cycle of its last write grant", req.name()));
      check_done(req, done);
      rd_requests_done++;
    endfunction

    // Every beat of the request is in memory exactly once and every burst of it
    // has had its B response.
    function void wr_done(int c, logic [11:0] done);
      dma_req req;
      longint unsigned beat;
      if (wr_q[c].size() == 0) begin
        fail($sformatf("wr%0d done with no request", c));
        return;
      end
      req = wr_q[c].pop_front();
      for (int unsigned i = 0; i < req.beats; i++) begin
        beat = req.first_beat() + i;
        if (!wcount.exists(beat) || wcount[beat] != 1) begin
          fail(
              $sformatf(
              "%s beat %0d written %0d times", req.name(), i, wcount.exists(beat) ? wcount[beat] : 0
              ));
        end else if (wmem[beat] !== req.beat_data(i)) begin
          fail($sformatf("%s beat %0d data mismatch in memory", req.name(), i));
        end
        if (!bdone.exists(beat)) fail($sformatf("%s done before the B of beat %0d", req.name(), i));
      end
      check_done(req, done);
      wr_requests_done++;
    endfunction

    function void flush();
      foreach (rd_q[c]) rd_q[c].delete();
      foreach (wr_q[c]) wr_q[c].delete();
      wmem.delete();
      wcount.delete();
      bdone.delete();
    endfunction
  endclass

  // AXI4 SLAVE MEMORY
  class axi_mem_model;
    typedef struct {
      int unsigned     id;
      longint unsigned beat;
      int unsigned     len;
      int unsigned     sent;
      longint          due;
    } rd_burst_t;

    typedef struct {
      int unsigned     id;
      longint unsigned beat;
      int unsigned     len;
      int unsigned     got;
      logic [1:0]      resp;
    } wr_burst_t;

    typedef struct {
      logic [255:0] data;
      logic         last;
    } w_beat_t;

    typedef struct {
      logic [1:0]      resp;
      longint          due;
      longint unsigned beat;
      int unsigned     len;
    } b_resp_t;

    virtual hsl_dma_if vif;
    dma_knobs          knobs;
    dma_scoreboard     sb;
    rd_burst_t         reads         [ $];
    wr_burst_t         writes        [ $];
    w_beat_t           wbeats        [ $];
    b_resp_t           bq            [16] [$];
    bit                rd_id_busy    [16];
    int                wr_outstanding          = 0;
    int                rd_max_seen             = 0;
    int                wr_max_seen             = 0;
    int                r_current               = -1;
    int                b_current               = -1;
    longint            now                     = 0;
    // throughput window on the R channel
    longint            r_first                 = -1;
    longint            r_last                  = -1;
    int                r_count                 = 0;
    longint            w_first                 = -1;
    longint            w_last                  = -1;
    int                w_count                 = 0;

    function new(virtual hsl_dma_if vif, dma_knobs knobs, dma_scoreboard sb);
      this.vif = vif;
      this.knobs = knobs;
      this.sb = sb;
    endfunction

    function void check_addr(string ch, logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                             logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
      if (len > 7) sb.fail($sformatf("%s len %0d above 7", ch, len));
      if (addr[4:0] != 0) sb.fail($sformatf("%s address %h not 32 B aligned", ch, addr));
      if ((addr[11:0] + (len + 1) * 32) > 4096)
        sb.fail($sformatf("%s burst at %h of %0d beats crosses 4 KB", ch, addr, len + 1));
      if (size != 3'd5 || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000)
        sb.fail($sformatf(
                "%s attributes size %0d burst %0d cache %0d prot %0d", ch, size, burst, cache, prot
                ));
    endfunction

    function longint unsigned latency();
      return $urandom_range(knobs.lat_max, knobs.lat_min);
    endfunction

    function void sample ();
      int outstanding_rd = 0;
      now++;
      // AR
      if (vif.arvalid && vif.arready) begin
        rd_burst_t burst;
        check_addr("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache, vif.arprot);
        if (rd_id_busy[vif.arid]) sb.fail($sformatf("read ID %0d reused while busy", vif.arid));
        rd_id_busy[vif.arid] = 1;
        burst.id = vif.arid;
        burst.beat = vif.araddr >> 5;
        burst.len = vif.arlen + 1;
        burst.sent = 0;
        burst.due = now + latency();
        reads.push_back(burst);
        foreach (rd_id_busy[i]) outstanding_rd += rd_id_busy[i];
        if (outstanding_rd > rd_max_seen) rd_max_seen = outstanding_rd;
        if (outstanding_rd > 16) sb.fail($sformatf("%0d reads outstanding", outstanding_rd));
      end
      // R
      if (vif.rvalid && vif.rready) begin
        r_count++;
        if (r_first < 0) r_first = now;
        r_last = now;
        reads[r_current].sent++;
        if (reads[r_current].sent == reads[r_current].len) begin
          rd_id_busy[reads[r_current].id] = 0;
          reads.delete(r_current);
        end
        r_current = -1;
      end
      // AW
      if (vif.awvalid && vif.awready) begin
        wr_burst_t burst;
        check_addr("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache, vif.awprot);
        burst.id   = vif.awid;
        burst.beat = vif.awaddr >> 5;
        burst.len  = vif.awlen + 1;
        burst.got  = 0;
        burst.resp = 2'b00;
        writes.push_back(burst);
        wr_outstanding++;
        if (wr_outstanding > wr_max_seen) wr_max_seen = wr_outstanding;
        if (wr_outstanding > 8) sb.fail($sformatf("%0d writes outstanding", wr_outstanding));
      end
      // W, in AW order. Beats may come ahead of their AW and wait here.
      if (vif.wvalid && vif.wready) begin
        w_beat_t wb;
        w_count++;
        if (w_first < 0) w_first = now;
        w_last = now;
        if (vif.wstrb !== '1) sb.fail($sformatf("wstrb %h", vif.wstrb));
        wb.data = vif.wdata;
        wb.last = vif.wlast;
        wbeats.push_back(wb);
      end
      while (writes.size() != 0 && wbeats.size() != 0) begin
        w_beat_t wb = wbeats.pop_front();
        longint unsigned beat = writes[0].beat + writes[0].got;
        if (sb.wcount.exists(beat)) sb.wcount[beat]++;
        else sb.wcount[beat] = 1;
        sb.wmem[beat]  = wb.data;
        writes[0].resp = dma_content::worst(writes[0].resp, dma_content::resp_of(beat, 1));
        writes[0].got++;
        if (wb.last !== (writes[0].got == writes[0].len))
          sb.fail($sformatf("wlast %0d on beat %0d of %0d", wb.last, writes[0].got, writes[0].len));
        if (writes[0].got == writes[0].len) begin
          b_resp_t b;
          b.resp = writes[0].resp;
          b.due  = now + (knobs.fixed_latency ? knobs.lat_min : latency());
          b.beat = writes[0].beat;
          b.len  = writes[0].len;
          bq[writes[0].id].push_back(b);
          writes.delete(0);
        end
      end
      if (wbeats.size() > 64) sb.fail("W beats far ahead of their AW");
      // B
      if (vif.bvalid && vif.bready) begin
        b_resp_t b = bq[b_current].pop_front();
        for (int unsigned i = 0; i < b.len; i++) sb.bdone[b.beat+i] = 1;
        wr_outstanding--;
        b_current = -1;
      end
    endfunction

    function void drive();
      vif.arready = chance(knobs.ar_ready_pct);
      vif.awready = chance(knobs.aw_ready_pct);
      vif.wready  = chance(knobs.w_ready_pct);

      // R: a presented beat is held until taken. Otherwise a due burst is
      // picked at random, so bursts of different IDs interleave beat by beat.
      if (r_current < 0) begin
        int candidates[$];
        foreach (reads[i]) if (reads[i].due <= now) candidates.push_back(i);
        if (candidates.size() != 0 && !chance(knobs.r_gap_pct)) begin
          if (knobs.interleave) r_current = candidates[$urandom_range(candidates.size()-1)];
          else begin
            r_current = candidates[0];
            foreach (candidates[i]) if (reads[candidates[i]].sent != 0) r_current = candidates[i];
          end
        end
      end
      if (r_current >= 0) begin
        longint unsigned beat = reads[r_current].beat + reads[r_current].sent;
        vif.rvalid = 1'b1;
        vif.rid    = reads[r_current].id[3:0];
        vif.rdata  = dma_content::mem_word(beat);
        vif.rresp  = dma_content::resp_of(beat, 0);
        vif.rlast  = (reads[r_current].sent + 1 == reads[r_current].len);
      end else begin
        vif.rvalid = 1'b0;
        vif.rid    = $urandom();
        vif.rlast  = $urandom();
      end

      // B: in order per ID, in any order across IDs
      if (b_current < 0) begin
        int candidates[$];
        foreach (bq[i]) if (bq[i].size() != 0 && bq[i][0].due <= now) candidates.push_back(i);
        if (candidates.size() != 0 && !chance(knobs.b_gap_pct))
          b_current = candidates[$urandom_range(candidates.size()-1)];
      end
      if (b_current >= 0) begin
        vif.bvalid = 1'b1;
        vif.bid    = b_current[3:0];
        vif.bresp  = bq[b_current][0].resp;
      end else begin
        vif.bvalid = 1'b0;
        vif.bid    = $urandom();
        vif.bresp  = $urandom();
      end
    endfunction

    function void flush();
      reads.delete();
      writes.delete();
      wbeats.delete();
      foreach (bq[i]) bq[i].delete();
      foreach (rd_id_busy[i]) rd_id_busy[i] = 0;
      wr_outstanding = 0;
      r_current = -1;
      b_current = -1;
    endfunction

    function void clear_window();
      r_first = -1;
      r_last  = -1;
      r_count = 0;
      w_first = -1;
      w_last  = -1;
      w_count = 0;
    endfunction
  endclass

  // GLOBAL BUFFER PORTS
  class glb_model;
    virtual hsl_dma_if vif;
    dma_knobs          knobs;
    dma_scoreboard     sb;
    int                src_returns[$];  // source read addresses, -1 for no read

    function new(virtual hsl_dma_if vif, dma_knobs knobs, dma_scoreboard sb);
      this.vif = vif;
      this.knobs = knobs;
      this.sb = sb;
    endfunction

    function void sample ();
      if (vif.fill_req && vif.fill_gnt) begin
        if (!vif.fill_we) sb.fail("fill port request without write enable");
        sb.fill_write(vif.fill_addr, vif.fill_wdata);
      end
      if (vif.src_req && vif.src_gnt) begin
        if (vif.src_we) sb.fail("source port request with write enable");
        src_returns.push_back(int'(vif.src_addr));
      end else begin
        src_returns.push_back(-1);
      end
    endfunction

    // A read granted in one cycle returns HSL_GLB_RD_LAT cycles later.
    function void drive();
      int returning = -1;
      if (src_returns.size() >= HSL_GLB_RD_LAT) returning = src_returns.pop_front();
      vif.fill_gnt   = vif.fill_req && chance(knobs.fill_gnt_pct);
      vif.src_gnt    = vif.src_req && chance(knobs.src_gnt_pct);
      vif.src_rvalid = returning >= 0;
      vif.src_rdata  = returning >= 0 ? dma_content::glb_word(returning) : {8{$urandom()}};
    endfunction

    function void flush();
      src_returns.delete();
    endfunction
  endclass

  // CLIENT DRIVERS
  class client_driver;
    virtual hsl_dma_if vif;
    dma_knobs          knobs;
    dma_scoreboard     sb;
    dma_req            pending [6] [$];  // 0 to 3 read clients, 4 and 5 write clients
    dma_req            offered [6];
    int                accepted                                                        = 0;

    function new(virtual hsl_dma_if vif, dma_knobs knobs, dma_scoreboard sb);
      this.vif = vif;
      this.knobs = knobs;
      this.sb = sb;
    endfunction

    function void add(dma_req req);
      pending[req.write?4+req.client : req.client].push_back(req);
    endfunction

    function int queued();
      int count = 0;
      foreach (pending[i]) count += pending[i].size() + (offered[i] != null);
      return count;
    endfunction

    function void sample ();
      for (int c = 0; c < 4; c++) begin
        if (vif.rd_req_valid[c] && vif.rd_req_ready[c]) begin
          sb.accept(offered[c]);
          offered[c] = null;
          accepted++;
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (vif.wr_req_valid[c] && vif.wr_req_ready[c]) begin
          sb.accept(offered[4+c]);
          offered[4+c] = null;
          accepted++;
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (vif.rd_valid[c] && vif.rd_ready[c])
          sb.data_beat(c, vif.rd_data, vif.rd_resp, vif.rd_last, vif.rd_tag);
        if (vif.rd_done_valid[c] && vif.rd_done_ready[c]) sb.rd_done(2 + c, vif.rd_done);
        if (vif.wr_done_valid[c] && vif.wr_done_ready[c]) sb.wr_done(c, vif.wr_done);
      end
    endfunction

    function void drive();
      logic [255:0] inline_data = {8{$urandom()}};
      for (int i = 0; i < 6; i++) begin
        if (offered[i] == null && pending[i].size() != 0 && !chance(knobs.req_gap_pct))
          offered[i] = pending[i].pop_front();
      end
      for (int c = 0; c < 4; c++) begin
        vif.rd_req_valid[c]  = (offered[c] != null);
        vif.rd_req[c*90+:90] = (offered[c] != null) ? offered[c].pack() : {3{$urandom()}};
      end
      for (int c = 0; c < 2; c++) begin
        vif.wr_req_valid[c]  = (offered[4+c] != null);
        vif.wr_req[c*90+:90] = (offered[4+c] != null) ? offered[4+c].pack() : {3{$urandom()}};
      end
      // Only the completion client carries inline data.
      if (offered[4] != null) inline_data = offered[4].inline_data;
      vif.wr_inline_data = inline_data;
      for (int c = 0; c < 2; c++) begin
        vif.rd_ready[c] = chance(knobs.client_ready_pct);
        vif.rd_done_ready[c] = chance(knobs.client_ready_pct);
        vif.wr_done_ready[c] = chance(knobs.client_ready_pct);
      end
    endfunction

    function void flush();
      foreach (pending[i]) pending[i].delete();
      foreach (offered[i]) offered[i] = null;
    endfunction

    function void idle();
      vif.rd_req_valid = '0;
      vif.wr_req_valid = '0;
      vif.rd_ready = '0;
      vif.rd_done_ready = '0;
      vif.wr_done_ready = '0;
    endfunction
  endclass

  // REQUEST GENERATOR
  class dma_generator;
    longint unsigned wr_next [2];
    int              long_pct     = 15;

    function new();
      wr_next[0] = 40'h10_0000_0000;
      wr_next[1] = 40'h20_0000_0000;
    endfunction

    function int unsigned pick_beats(int unsigned max_beats);
      int unsigned roll = $urandom_range(99);
      int unsigned beats;
      if (roll < 40) beats = $urandom_range(8, 1);
      else if (roll < 100 - long_pct) beats = $urandom_range(64, 9);
      else beats = $urandom_range(max_beats, 65);
      return (beats > max_beats) ? max_beats : beats;
    endfunction

    // Half of the reads start in the last 16 beats of a page, so most of them
    // cross 4 KB.
    function dma_req make(int client, bit write, int unsigned beats = 0);
      dma_req req = new();
      req.client = client;
      req.write = write;
      req.tag = $urandom();
      req.cls = $urandom_range(9);
      req.jslot = $urandom_range(2);
      req.inline_data = {8{$urandom()}};
      if (!write) begin
        req.beats = (beats != 0) ? beats : pick_beats(300);
        req.addr = {$urandom_range(32'h0FFF_FFFF), 12'h000};
        req.addr[11:5] = chance(50) ? $urandom_range(127, 112) : $urandom_range(127);
        req.glb = (client == 3 ? 16'h4000 : 16'h0000) + $urandom_range(16'h3FFF - req.beats);
      end else begin
        req.beats = (client == 0) ? 1 : (beats != 0) ? beats : pick_beats(400);
        req.addr  = wr_next[client];
        wr_next[client] += (req.beats + $urandom_range(130)) * 32;
        req.glb = $urandom_range(16'h7FFF);
      end
      return req;
    endfunction
  endclass

  // ENVIRONMENT
  class dma_env;
    virtual hsl_dma_if vif;
    dma_knobs          knobs;
    dma_scoreboard     sb;
    axi_mem_model      mem;
    glb_model          glb;
    client_driver      clients;
    dma_generator      gen;
    int                reset_errors = 0;

    function new(virtual hsl_dma_if vif);
      this.vif = vif;
      knobs = new();
      sb = new();
      mem = new(vif, knobs, sb);
      glb = new(vif, knobs, sb);
      clients = new(vif, knobs, sb);
      gen = new();
    endfunction

    // Every valid and ready output stays low while reset is asserted.
    function void check_reset_outputs();
      if (vif.arvalid || vif.awvalid || vif.wvalid || vif.rready || vif.bready ||
        (|vif.rd_req_ready) || (|vif.rd_valid) || (|vif.rd_done_valid) ||
        (|vif.wr_req_ready) || (|vif.wr_done_valid) || vif.fill_req || vif.src_req ||
        vif.prf_rd_beat || vif.prf_wr_beat) begin
        reset_errors++;
        sb.fail($sformatf(
                "output high in reset: ar %b aw %b w %b r %b b %b rdq %b rd %b rdd %b wrq %b wrd %b fill %b src %b",
                vif.arvalid,
                vif.awvalid,
                vif.wvalid,
                vif.rready,
                vif.bready,
                vif.rd_req_ready,
                vif.rd_valid,
                vif.rd_done_valid,
                vif.wr_req_ready,
                vif.wr_done_valid,
                vif.fill_req,
                vif.src_req
                ));
      end
    endfunction

    function void sample ();
      if (!vif.rst_n) begin
        check_reset_outputs();
        return;
      end
      mem.sample();
      glb.sample();
      clients.sample();
    endfunction

    function void drive();
      if (!vif.rst_n) return;
      mem.drive();
      glb.drive();
      clients.drive();
    endfunction

    function void flush();
      sb.flush();
      mem.flush();
      glb.flush();
      clients.flush();
    endfunction

    function int busy();
      return sb.outstanding() + clients.queued();
    endfunction
  endclass

endpackage

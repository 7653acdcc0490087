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
  logic [  2:0] rd_kill;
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
    static longint cmd_err_beat = -1;  // completion write answered with SLVERR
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
      if (write && cmd_err_beat >= 0 && beat == longint'(cmd_err_beat)) return 2'b10;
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

  // ONE AXI BURST OF A REQUEST
  // Bursts are structs, because constructing an object draws on the
  // thread's random generator and would change the stimulus of every seed.
  typedef struct {
    int unsigned     offset;  // first beat in the request
    int unsigned     beats;
    longint unsigned addr;
    int unsigned     id;
    bit              shown;  // presented on AR or AW
    bit              dropped;  // drained without an AR
  } dma_burst_t;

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
    dma_burst_t              bursts[$];
    int unsigned             kill_mark;  // killed cycles of its job slot before it was accepted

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

    // Bursts of at most eight beats that stay within a 4 KB page.
    function void split();
      longint unsigned at = addr;
      int unsigned left = beats;
      bursts.delete();
      while (left != 0) begin
        dma_burst_t burst;
        int unsigned room = (4096 - int'(at % 4096)) / 32;
        burst.offset = beats - left;
        burst.addr = at;
        burst.beats = left;
        if (burst.beats > 8) burst.beats = 8;
        if (burst.beats > room) burst.beats = room;
        burst.id = 0;
        burst.shown = 0;
        burst.dropped = 0;
        bursts.push_back(burst);
        at += burst.beats * 32;
        left -= burst.beats;
      end
    endfunction

    function int burst_of(int unsigned beat);
      foreach (bursts[i]) if (beat < bursts[i].offset + bursts[i].beats) return i;
      return 0;
    endfunction

    function string burst_name(int i);
      return $sformatf("%s burst at beat %0d", name(), bursts[i].offset);
    endfunction

    function bit tile_read();
      return !write && (client == 1 || client == 2);
    endfunction
  endclass

  typedef struct {
    dma_req      req;
    int unsigned index;
  } burst_ref_t;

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
    // bursts in the order they must reach AR and AW
    burst_ref_t          ar_expect[$];
    burst_ref_t          aw_expect[$];
    burst_ref_t          ar_current;  // last burst presented on AR
    int unsigned         rd_bursts = 0;
    int unsigned         aw_presented = 0;
    // job slot kills as the read engine sees them, a cycle late
    bit                  kill_prev[3];
    int unsigned         kill_cycles[3];
    bit                  halted = 0;
    int                  dropped_bursts = 0;
    int                  zero_beats = 0;
    int                  killed_shown = 0;  // cycles of a killed slot's AR held on the port
    int                  cut_requests = 0;  // reads dropped after their first bursts were shown
    int                  halt_aw_taken = 0;  // AWs taken after the halt
    int                  halt_w_beats = 0;  // W beats sent after the halt

    function void fail(string text);
      errors++;
      if (errors <= 20) $display("FAIL: %s", text);
    endfunction

    function void accept(dma_req req);
      req.done_beats = 0;
      req.worst = 2'b00;
      req.split();
      if (req.write) begin
        foreach (req.bursts[i]) begin
          req.bursts[i].id = req.client;
          aw_expect.push_back('{req, i});
        end
        wr_q[req.client].push_back(req);
      end else begin
        req.kill_mark = kill_cycles[req.jslot];
        foreach (req.bursts[i]) begin
          req.bursts[i].id = rd_bursts % 16;
          rd_bursts++;
          ar_expect.push_back('{req, i});
        end
        rd_q[req.client].push_back(req);
      end
    endfunction

    // KILLED READS
    // Only a tile read whose slot has been killed since it was accepted may
    // be taken off AR.
    function bit may_drop(dma_req req);
      return req.tile_read() && kill_cycles[req.jslot] != req.kill_mark;
    endfunction

    function void drop(dma_req req, int index, string where);
      if (!req.tile_read()) fail($sformatf("%s dropped (%s)", req.burst_name(index), where));
      else if (!may_drop(req))
        fail($sformatf("%s dropped with slot %0d never killed (%s)", req.burst_name(index),
                       req.jslot, where));
      if (index > 0 && req.bursts[index-1].shown) cut_requests++;
      req.bursts[index].dropped = 1;
      dropped_bursts++;
    endfunction

    // A beat drains from a burst that has not been presented only if the
    // burst was dropped, with zeros and OKAY.
    function void expect_beat(dma_req req, int unsigned index, string where,
                              output logic [255:0] data, output logic [1:0] resp);
      int burst = req.burst_of(index);
      if (!req.bursts[burst].shown) begin
        if (!req.bursts[burst].dropped) drop(req, burst, where);
        data = '0;
        resp = 2'b00;
        zero_beats++;
      end else begin
        data = req.beat_data(index);
        resp = dma_content::resp_of(req.first_beat() + index, 0);
      end
    endfunction

    function void kill_sample(logic [2:0] kill);
      for (int s = 0; s < 3; s++) begin
        kill_prev[s] = kill[s];
        if (kill[s]) kill_cycles[s]++;
      end
    endfunction

    // An AR presented for the first time. Bursts ahead of it that were not
    // shown must have been dropped.
    function void ar_new(logic [3:0] id, logic [39:0] addr, logic [7:0] len);
      while (1) begin
        burst_ref_t head;
        dma_req req;
        int i;
        if (ar_expect.size() == 0) begin
          fail($sformatf("AR id %0d at %h with no burst expected", id, addr));
          return;
        end
        head = ar_expect.pop_front();
        req = head.req;
        i = head.index;
        if (req.bursts[i].dropped) continue;
        if (req.bursts[i].addr == addr && req.bursts[i].beats == len + 1 && req.bursts[i].id == id)
        begin
          req.bursts[i].shown = 1;
          ar_current = head;
          if (req.tile_read() && kill_prev[req.jslot])
            fail($sformatf("%s shown on AR with slot %0d killed", req.burst_name(i), req.jslot));
          return;
        end
        if (!may_drop(req)) begin
          fail($sformatf("AR id %0d at %h len %0d, expected %s id %0d at %h len %0d", id, addr, len,
                         req.burst_name(i), req.bursts[i].id, req.bursts[i].addr,
                         req.bursts[i].beats - 1));
          return;
        end
        drop(req, i, "skipped on AR");
      end
    endfunction

    // The burst of the AR on the port, if it is one still expected.
    function dma_req on_port(logic [3:0] id, logic [39:0] addr);
      if (ar_current.req != null && ar_current.req.bursts[ar_current.index].id == id &&
          ar_current.req.bursts[ar_current.index].addr == addr)
        return ar_current.req;
      for (int i = 0; i < ar_expect.size() && i < 32; i++) begin
        dma_req req = ar_expect[i].req;
        if (req.bursts[ar_expect[i].index].id == id && req.bursts[ar_expect[i].index].addr == addr)
          return req;
      end
      return null;
    endfunction

    // An AR presented before its slot was killed stays until taken.
    function void ar_held();
      if (ar_current.req != null && ar_current.req.tile_read() && kill_prev[ar_current.req.jslot])
        killed_shown++;
    endfunction

    // An AW presented for the first time. Writes are never dropped, and none
    // is presented once a completion write has had an error response.
    function void aw_new(logic [3:0] id, logic [39:0] addr, logic [7:0] len);
      burst_ref_t head;
      int i;
      if (halted) fail($sformatf("AW id %0d at %h presented after the halt", id, addr));
      if (aw_expect.size() == 0) begin
        fail($sformatf("AW id %0d at %h with no burst expected", id, addr));
        return;
      end
      head = aw_expect.pop_front();
      i = head.index;
      if (head.req.bursts[i].addr != addr || head.req.bursts[i].beats != len + 1 ||
          head.req.bursts[i].id != id)
        fail($sformatf("AW id %0d at %h len %0d, expected %s id %0d at %h len %0d", id, addr, len,
                       head.req.burst_name(i), head.req.bursts[i].id, head.req.bursts[i].addr,
                       head.req.bursts[i].beats - 1));
      head.req.bursts[i].shown = 1;
      aw_presented++;
    endfunction

    // Every burst accepted so far has been presented or dropped.
    function void check_bursts_settled(string phase);
      while (ar_expect.size() != 0 && ar_expect[0].req.bursts[ar_expect[0].index].dropped)
        void'(ar_expect.pop_front());
      if (ar_expect.size() != 0)
        fail($sformatf("%s: %s never presented on AR", phase,
                       ar_expect[0].req.burst_name(ar_expect[0].index)));
      if (aw_expect.size() != 0)
        fail($sformatf("%s: %s never presented on AW", phase,
                       aw_expect[0].req.burst_name(aw_expect[0].index)));
    endfunction

    // Work that must still finish after a halt: every read, and every
    // accepted write whose bursts have all been presented.
    function int halt_owed();
      int count = 0;
      foreach (rd_q[c]) count += rd_q[c].size();
      foreach (wr_q[c]) begin
        for (int i = 0; i < wr_q[c].size(); i++) begin
          dma_req req = wr_q[c][i];
          bit all_shown = 1;
          foreach (req.bursts[k]) all_shown &= req.bursts[k].shown;
          count += all_shown;
        end
      end
      return count;
    endfunction

    function int wr_held();
      int count = 0;
      foreach (wr_q[c]) count += wr_q[c].size();
      return count;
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
      logic [255:0] want_data;
      logic [1:0] want_resp;
      if (rd_q[c].size() == 0) begin
        fail($sformatf("rd%0d beat with no request", c));
        return;
      end
      req = rd_q[c][0];
      expect_beat(req, req.done_beats, "data beat", want_data, want_resp);
      rd_beats++;
      if (data !== want_data)
        fail($sformatf("%s beat %0d data mismatch", req.name(), req.done_beats));
      if (resp !== want_resp)
        fail($sformatf("%s beat %0d resp %0d, expected %0d", req.name(), req.done_beats, resp,
                       want_resp));
      if (tag !== req.tag) fail($sformatf("%s beat tag %0d", req.name(), tag));
      req.done_beats++;
      if (last !== (req.done_beats == req.beats))
        fail($sformatf("%s last %0d at beat %0d", req.name(), last, req.done_beats - 1));
      req.worst = dma_content::worst(req.worst, want_resp);
      if (req.done_beats == req.beats) begin
        void'(rd_q[c].pop_front());
        rd_requests_done++;
        if (req.worst != 0) error_requests++;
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
      logic [255:0] want_data;
      logic [1:0] want_resp;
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
      expect_beat(req, req.done_beats, "fill write", want_data, want_resp);
      if (data !== want_data)
        fail($sformatf("%s fill beat %0d data mismatch", req.name(), req.done_beats));
      req.worst = dma_content::worst(req.worst, want_resp);
      req.done_beats++;
      req.last_fill_time = $time;
    endfunction

    // A fill done carries the worst response of the beats as they drained,
    // in which a dropped burst counts as OKAY.
    function void check_done(dma_req req, logic [11:0] done, logic [1:0] worst);
      if (done[3:0] !== req.tag) fail($sformatf("%s done tag %0d", req.name(), done[3:0]));
      if (done[5:4] !== worst)
        fail($sformatf("%s done resp %0d, expected %0d", req.name(), done[5:4], worst));
      if (done[9:6] !== req.cls) fail($sformatf("%s done class %0d", req.name(), done[9:6]));
      if (done[11:10] !== req.jslot) fail($sformatf("%s done slot %0d", req.name(), done[11:10]));
      if (worst != 0) error_requests++;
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
      check_done(req, done, req.worst);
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
      foreach (req.bursts[i])
      if (!req.bursts[i].shown) fail($sformatf("%s done with no AW", req.burst_name(i)));
      check_done(req, done, req.expected_worst());
      wr_requests_done++;
    endfunction

    function void flush();
      foreach (rd_q[c]) rd_q[c].delete();
      foreach (wr_q[c]) wr_q[c].delete();
      ar_expect.delete();
      aw_expect.delete();
      ar_current.req = null;
      rd_bursts = 0;
      aw_presented = 0;
      halted = 0;
      foreach (kill_prev[s]) kill_prev[s] = 0;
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
    // presentation state of the last cycle
    bit                ar_waiting              = 0;
    bit                aw_waiting              = 0;
    int unsigned       w_bursts                = 0;  // bursts whose first W beat has been sent
    bit                w_in_burst              = 0;
    // An error B of the completion client waits up to 200 cycles for an AW
    // on the port, so that the halt meets a presented AW.
    bit                aim_error_b             = 0;
    int                error_b_waited          = 0;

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
      // PRESENTATION
      // An AR or AW stays on the port until taken. The W beats of a burst
      // follow its AW.
      if (ar_waiting && !vif.arvalid) sb.fail("AR withdrawn before its handshake");
      if (aw_waiting && !vif.awvalid) sb.fail("AW withdrawn before its handshake");
      if (vif.arvalid && !ar_waiting) sb.ar_new(vif.arid, vif.araddr, vif.arlen);
      else if (vif.arvalid) sb.ar_held();
      if (vif.awvalid && !aw_waiting) sb.aw_new(vif.awid, vif.awaddr, vif.awlen);
      ar_waiting = vif.arvalid && !vif.arready;
      aw_waiting = vif.awvalid && !vif.awready;
      if (vif.wvalid && vif.wready) begin
        if (!w_in_burst) begin
          if (w_bursts >= sb.aw_presented) sb.fail("W beat ahead of its AW");
          w_bursts++;
        end
        w_in_burst = !vif.wlast;
        if (sb.halted) sb.halt_w_beats++;
      end
      if (vif.awvalid && vif.awready && sb.halted) sb.halt_aw_taken++;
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
        if (vif.bid == 0 && vif.bresp != 2'b00) sb.halted = 1;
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
        bit wait_for_aw = 0;
        if (aim_error_b && bq[0].size() != 0 && bq[0][0].resp != 2'b00 && !vif.awvalid &&
            error_b_waited < 200) begin
          wait_for_aw = 1;
          error_b_waited++;
        end
        foreach (bq[i])
        if (bq[i].size() != 0 && bq[i][0].due <= now && !(i == 0 && wait_for_aw))
          candidates.push_back(i);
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
      ar_waiting = 0;
      aw_waiting = 0;
      w_bursts = 0;
      w_in_burst = 0;
      error_b_waited = 0;
    endfunction

    function int b_owed();
      int count = 0;
      foreach (bq[i]) count += bq[i].size();
      return count;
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

    function int reads_queued();
      int count = 0;
      for (int c = 0; c < 4; c++) count += pending[c].size() + (offered[c] != null);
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

    // A tile read of job slot s is queued, offered or not yet finished.
    function bit slot_busy(int s);
      for (int c = 1; c <= 2; c++) begin
        if (offered[c] != null && offered[c].jslot == s) return 1;
        for (int i = 0; i < pending[c].size(); i++) if (pending[c][i].jslot == s) return 1;
        for (int i = 0; i < sb.rd_q[c].size(); i++) if (sb.rd_q[c][i].jslot == s) return 1;
      end
      return 0;
    endfunction

    // About half of the slot's queued tile reads are withdrawn, as an aborted
    // job issues no new loads. The rest are offered under the kill, and the
    // read engine must drop them too.
    function void withdraw(int s);
      for (int c = 1; c <= 2; c++) begin
        dma_req kept[$];
        for (int i = 0; i < pending[c].size(); i++)
        if (pending[c][i].jslot != s || chance(50)) kept.push_back(pending[c][i]);
        pending[c] = kept;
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

  // JOB SLOT KILLS
  // rd_kill[s] rises as the abort of the job in slot s is written and stays
  // high until the job's result is taken, which is never before its tile
  // reads are back. A slot with no tile reads may also see a single-cycle
  // pulse, as an abort that names a job not yet handed on gives.
  class kill_driver;
    virtual hsl_dma_if vif;
    client_driver      clients;
    dma_scoreboard     sb;
    int unsigned       start_permille = 0;  // per slot and cycle, 0 keeps rd_kill low
    int unsigned       aim_pct = 20;  // per cycle while a tile read of the slot is on AR
    int unsigned       pulse_pct = 25;
    int                state[3];  // 0 idle, 1 held, 2 held until the release
    int unsigned       hold[3];
    int                kills = 0;
    int                pulses = 0;

    function new(virtual hsl_dma_if vif, client_driver clients, dma_scoreboard sb);
      this.vif = vif;
      this.clients = clients;
      this.sb = sb;
    endfunction

    // Some kills are aimed at a slot whose tile read is on AR, so that the
    // kill meets the AR handshake or a presented AR.
    function void drive();
      logic [2:0] kill = '0;
      dma_req     shown = null;
      if (start_permille != 0 && vif.arvalid) shown = sb.on_port(vif.arid, vif.araddr);
      for (int s = 0; s < 3; s++) begin
        case (state[s])
          0: begin
            if (start_permille != 0 && ($urandom_range(999) < start_permille ||
                (shown != null && shown.tile_read() && shown.jslot == s && chance(aim_pct))))
            begin
              kill[s] = 1'b1;
              if (!clients.slot_busy(s) && chance(pulse_pct)) begin
                pulses++;
              end else begin
                state[s] = 1;
                kills++;
                clients.withdraw(s);
              end
            end
          end
          1: begin
            kill[s] = 1'b1;
            if (!clients.slot_busy(s)) begin
              state[s] = 2;
              hold[s]  = $urandom_range(20);
            end
          end
          default: begin
            kill[s] = 1'b1;
            if (hold[s] == 0) begin
              kill[s]  = 1'b0;
              state[s] = 0;
            end else begin
              hold[s]--;
            end
          end
        endcase
      end
      vif.rd_kill = kill;
    endfunction

    function bit idle();
      return state[0] == 0 && state[1] == 0 && state[2] == 0;
    endfunction

    function void flush();
      foreach (state[s]) state[s] = 0;
      vif.rd_kill = '0;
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
    kill_driver        kills;  // made by the tests that kill slots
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
      sb.kill_sample(vif.rd_kill);
    endfunction

    function void drive();
      if (!vif.rst_n) return;
      mem.drive();
      glb.drive();
      clients.drive();
      if (kills != null) kills.drive();
    endfunction

    function void flush();
      sb.flush();
      mem.flush();
      glb.flush();
      clients.flush();
      if (kills != null) kills.flush();
    endfunction

    function int busy();
      return sb.outstanding() + clients.queued();
    endfunction
  endclass

endpackage

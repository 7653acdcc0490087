// ==========================================================================
// SCOREBOARD
// ==========================================================================

// A result record as read back from memory.
class hsl_tb_record;
  bit [511:0] header;
  int path[$];
  hsl_cigar_run cigar[$];

  function int unsigned read_id();
    return header[31:0];
  endfunction
  function int status();
    return header[39:32];
  endfunction
  function bit [7:0] flags();
    return header[47:40];
  endfunction
  function int mapq();
    return header[55:48];
  endfunction
  function int score();
    return int'(header[95:64]);
  endfunction
  function int second();
    return int'(header[127:96]);
  endfunction
  function longint query_start();
    return header[159:128];
  endfunction
  function longint query_end();
    return header[191:160];
  endfunction
  function int path_count();
    return header[223:192];
  endfunction
  function int cigar_count();
    return header[255:224];
  endfunction
  function longint penalty();
    return header[287:256];
  endfunction
  function int chain_count();
    return header[303:288];
  endfunction
  function int item_count();
    return header[319:304];
  endfunction
  function int ref_start();
    return header[335:320];
  endfunction
  function int ref_end();
    return header[351:336];
  endfunction
  function int unsigned job_tag();
    return header[383:352];
  endfunction
  function int tile_index();
    return header[399:384];
  endfunction

  function longint bytes();
    return hsl_bin_graph::pad32(64 + 4 * longint'(path_count()) + 4 * longint'(cigar_count()));
  endfunction
endclass

// Expected outcome of one tile.
class hsl_tb_expect;
  int status;
  int error_code;
  int error_class;
  hsl_record rec;  // null for a header-only record
  longint bytes;
  bit no_record;  // nothing may be written in the record slot
  bit no_header;  // the header write fails, so the header stays unwritten
  bit body_error;  // a body write fails and the header carries BUS_ERROR
endclass

class hsl_tb_scoreboard;
  localparam real TABLE_STEP = 1.0 / 16.0;

  hsl_tb_mem mem;
  int rows;
  longint bank_bytes;
  int records_checked;
  int transitions_checked;

  function new(hsl_tb_mem mem, int rows);
    this.mem   = mem;
    this.rows  = rows;
    bank_bytes = (rows == 16) ? 32768 : 8192;
  endfunction

  function hsl_tb_record read_record(longint address, int capacity);
    hsl_tb_record rec = new();
    longint limit = 32 * longint'(capacity);
    rec.header[255:0]   = mem.read_word(address);
    rec.header[511:256] = mem.read_word(address + 32);
    for (int n = 0; n < rec.path_count() && 64 + 4 * (n + 1) <= limit; n++)
    rec.path.push_back(mem.read32(address + 64 + 4 * n));
    for (int n = 0; n < rec.cigar_count(); n++) begin
      longint offset = 64 + 4 * longint'(rec.path_count()) + 4 * n;
      int unsigned word;
      hsl_cigar_run run;
      if (offset + 4 > limit) break;
      word = mem.read32(address + offset);
      run  = new(word[3:0], word[31:4]);
      rec.cigar.push_back(run);
    end
    return rec;
  endfunction

  // What the model and the capacity bound say about one tile.
  function hsl_tb_expect expect_tile(hsl_tb_job job, int t);
    hsl_tb_expect result = new();
    hsl_tile tile = job.tiles[t];
    hsl_model model;
    job.params.rows = rows;
    model = new(job.params, job.graph);
    result.status = 0;
    result.bytes = 64;
    if (job.tile_desc_error.exists(t)) begin
      result.status = 3;
      result.error_code = job.tile_desc_error[t];
      result.error_class = 2;
      result.no_record = 1;
      result.bytes = 0;
    end else if (job.record_capacity[t] < 2) begin
      // refused before every other tile check, and nothing is written
      result.status = 5;
      result.error_code = 8'h22;
      result.error_class = 6;
      result.no_record = 1;
      result.bytes = 0;
    end else if (tile.anchors.size() == 0 || tile.anchors.size() > 4096 || tile.query.size() == 0) begin
      result.status = 7;
      result.error_code = 8'h09;
      result.error_class = 8;
    end else if (!model.capacity_ok(
            tile,
            job.anchor_banks,
            job.ir_banks,
            job.seq_banks,
            job.topo_banks,
            bank_bytes,
            job.bin_size
        )) begin
      result.status = 1;
      result.error_code = 8'h20;
      result.error_class = 9;
    end else if (job.load_error.exists(t)) begin
      // BAD_TILE and CAPACITY tiles are never loaded, so they cannot get a load error
      result.status = 3;
      result.error_code = job.load_error[t];
      result.error_class = job.load_error_class[t];
    end else if (!hsl_model::anchors_in_order(tile)) begin
      // checked while the tile runs, and ahead of IR_OVERFLOW
      result.status = 6;
      result.error_code = 8'h04;
      result.error_class = 8;
    end else begin
      result.rec = model.map_tile(tile);
      if (result.rec.ir_overflow) begin
        result.status = 2;
        result.error_code = 8'h21;
        result.error_class = 9;
        result.rec = null;
      end else if (job.record_error.exists(t)) begin
        result.status = 3;
        result.error_code = job.record_error[t];
        result.error_class = 6;
        if (job.header_error.exists(t)) result.no_header = 1;
        else result.body_error = 1;
      end
    end
    return result;
  endfunction

  // True while the first header word still holds the guard pattern.
  function bit header_unwritten(hsl_tb_job job, int t);
    longint bad;
    return mem.guard_intact(job.record_address[t], 0, 32, bad);
  endfunction

  // Compares the record in memory with the model. Returns the bytes it should have written.
  function longint check_record(hsl_tb_job job, int t, hsl_tb_expect expected, string name);
    hsl_tile tile = job.tiles[t];
    hsl_tb_record got = read_record(job.record_address[t], job.record_capacity[t]);
    hsl_record rec = expected.rec;
    hsl_model model;
    longint written;
    longint guard_from;
    longint bad;
    string where = $sformatf("%s tile %0d", name, t);
    records_checked++;

    if (expected.no_record || expected.no_header) begin
      if (!mem.guard_intact(job.record_address[t], 0, expected.no_record ? job.record_slot[t] : 64,
                            bad))
        hsl_tb_log::fail($sformatf("%s: byte %0d of a record that must not be written was written",
                                   where, bad - job.record_address[t]));
      // a record whose header write failed still counts in full, up to the capacity
      expected.bytes = 0;
      if (expected.no_header) begin
        expected.bytes = rec.bytes();
        if (expected.bytes > 32 * longint'(job.record_capacity[t]))
          expected.bytes = 32 * longint'(job.record_capacity[t]);
      end
      return expected.bytes;
    end
    if (expected.body_error) begin
      hsl_tb_log::equal(got.read_id(), tile.read_id, {where, ": read ID"});
      hsl_tb_log::equal(got.job_tag(), job.tag, {where, ": job tag"});
      hsl_tb_log::equal(got.tile_index(), t, {where, ": tile index"});
      hsl_tb_log::equal(got.status(), 3, {where, ": status after a body write error"});
      hsl_tb_cover_points::add_record(got.status(), got.flags());
      written = got.bytes();
      if (!mem.guard_intact(job.record_address[t], written, job.record_slot[t], bad))
        hsl_tb_log::fail($sformatf("%s: byte %0d past the record was written", where,
                                   bad - job.record_address[t]));
      expected.bytes = written;
      return written;
    end
    hsl_tb_log::equal(got.read_id(), tile.read_id, {where, ": read ID"});
    hsl_tb_log::equal(got.job_tag(), job.tag, {where, ": job tag"});
    hsl_tb_log::equal(got.tile_index(), t, {where, ": tile index"});
    hsl_tb_cover_points::add_record(got.status(), got.flags());
    if (rec != null) hsl_tb_cover_points::add_model(job.params, job.graph, rec);

    if (rec == null) begin
      hsl_tb_log::equal(got.status(), expected.status, {where, ": status"});
      hsl_tb_log::equal(got.path_count(), 0, {where, ": header-only path count"});
      hsl_tb_log::equal(got.cigar_count(), 0, {where, ": header-only CIGAR count"});
      written = 64;
    end else begin
      // the model's record size decides truncation, never the design's counts
      bit truncated = rec.bytes() > 32 * longint'(job.record_capacity[t]);
      expected.status = truncated ? 5 : 0;
      if (truncated) begin
        expected.error_code  = 8'h22;
        expected.error_class = 6;
      end
      written = truncated ? 32 * longint'(job.record_capacity[t]) : got.bytes();
      hsl_tb_log::equal(got.status(), expected.status, {where, ": status"});
      hsl_tb_log::equal(got.flags(), rec.flags | (truncated ? 8'h01 : 8'h00), {where, ": flags"});
      hsl_tb_log::equal(got.mapq(), rec.mapq, {where, ": mapq"});
      hsl_tb_log::equal(got.score(), rec.score, {where, ": score"});
      hsl_tb_log::equal(got.second(), rec.second, {where, ": second-best score"});
      hsl_tb_log::check(got.score() == int'({{8{got.header[87]}}, got.header[87:64]}), {
                        where, ": score not sign-extended from 24 bits"});
      hsl_tb_log::equal(got.penalty(), rec.penalty, {where, ": penalty"});
      hsl_tb_log::equal(got.path_count(), rec.path.size(), {where, ": path count"});
      hsl_tb_log::equal(got.chain_count(), rec.flags[FLAG_UNMAPPED] ? 0 : rec.chain_count, {
                        where, ": chain count"});
      hsl_tb_log::equal(got.item_count(), rec.item_count, {where, ": item count"});
      if (!rec.flags[FLAG_UNMAPPED]) begin
        hsl_tb_log::equal(got.query_start(), rec.query_start, {where, ": query start"});
        hsl_tb_log::equal(got.query_end(), rec.query_end, {where, ": query end"});
        hsl_tb_log::equal(got.ref_start(), rec.ref_start, {where, ": start in first vertex"});
        hsl_tb_log::equal(got.ref_end(), rec.ref_end, {where, ": end in last vertex"});
      end
      foreach (got.path[n])
      if (n < rec.path.size())
        hsl_tb_log::equal(got.path[n], rec.path[n], $sformatf("%s: path vertex %0d", where, n));

      // CIGAR against the item list and the Gotoh DP
      if (!truncated) begin
        longint penalty;
        string  error;
        model = new(job.params, job.graph);
        error = model.check_cigar(got.cigar, tile.query, rec, penalty);
        hsl_tb_log::check(error == "", {where, ": CIGAR ", error});
        if (error == "") hsl_tb_log::equal(penalty, rec.penalty, {where, ": CIGAR penalty"});
        for (longint n = 64 + 4 * (got.path_count() + got.cigar_count()); n < written; n++)
        hsl_tb_log::equal(mem.read_byte(job.record_address[t] + n), 0, $sformatf(
                          "%s: pad byte %0d", where, n));
      end
      check_transitions(job, rec, tile, where);
    end

    // nothing written past the record
    guard_from = written;
    if (!mem.guard_intact(job.record_address[t], guard_from, job.record_slot[t], bad))
      hsl_tb_log::fail(
          $sformatf("%s: byte %0d past the record was written", where, bad - job.record_address[t]
          ));
    expected.bytes = written;
    return written;
  endfunction

  // Every transition of the best graph chain against equation 1 in double precision.
  function void check_transitions(hsl_tb_job job, hsl_record rec, hsl_tile tile, string where);
    hsl_model model = new(job.params, job.graph);
    real gamma = real'(job.params.gamma) / 4096.0;
    foreach (rec.best_list[c]) begin
      hsl_chain chain = rec.chains[rec.best_list[c]];
      for (
          int i = chain.end_anchor; rec.anchor_results[i].pred >= 0; i = rec.anchor_results[i].pred
      ) begin
        int  j = rec.anchor_results[i].pred;
        real exact = model.lc_score_real(tile.anchors[j], tile.anchors[i]);
        real fixed = real'(rec.anchor_results[i].f - rec.anchor_results[j].f) / 16.0;
        if (rec.anchor_results[i].f == SCORE_MAX) continue;
        transitions_checked++;
        hsl_tb_log::check(
            fixed - exact <= TABLE_STEP && exact - fixed <= TABLE_STEP, $sformatf(
            "%s: transition %0d->%0d scores %f, equation 1 gives %f", where, j, i, fixed, exact));
      end
      if (c > 0) begin
        hsl_pair pair = model.find_pair(rec, rec.best_list[c-1], rec.best_list[c]);
        longint dr = pair.paths[pair.bridge].distance;
        longint d = (dr > pair.dq) ? dr - pair.dq : pair.dq - dr;
        real exact;
        real fixed;
        if (d > 65535) d = 65535;
        exact = -(gamma * real'(d) + 0.5 * $ln(real'(d) + 1.0) / $ln(2.0));
        fixed = real'(rec.g[rec.best_list[c]] - rec.g[rec.best_list[c-1]] - chain.score) / 16.0;
        if (rec.g[rec.best_list[c]] == SCORE_MAX || rec.g[rec.best_list[c]] == -SCORE_MAX) continue;
        transitions_checked++;
        hsl_tb_log::check(fixed - exact <= TABLE_STEP && exact - fixed <= TABLE_STEP, $sformatf(
                          "%s: chain transition %0d->%0d scores %f, equation 1 gives %f",
                          where,
                          rec.best_list[c-1],
                          rec.best_list[c],
                          fixed,
                          exact
                          ));
      end
    end
  endfunction

  // Every record of the job and its completion entry.
  function void check_job(hsl_tb_job job, hsl_tb_completion entry, bit expect_phase, string name);
    int failed = 0;
    int first_failed = -1;
    int first_code = 0;
    int first_class = 0;
    longint bytes = 0;
    string where = $sformatf("%s job %0d", name, job.tag);
    job.has_record.delete();
    if (entry == null) begin
      hsl_tb_log::fail({where, ": no completion"});
      return;
    end
    if (job.job_status > 1) begin
      check_failed_job(job, entry, expect_phase, where);
      return;
    end
    foreach (job.tiles[t]) begin
      hsl_tb_expect expected = expect_tile(job, t);
      bytes += check_record(job, t, expected, where);
      job.has_record.push_back(!expected.no_record && !expected.no_header);
      if (expected.status != 0) begin
        failed++;
        if (first_failed < 0) begin
          first_failed = t;
          first_code   = expected.error_code;
          first_class  = expected.error_class;
        end
      end
    end
    hsl_tb_log::equal(entry.job_tag(), job.tag, {where, ": completion tag"});
    hsl_tb_log::equal(entry.status(), failed > 0 ? 1 : 0, {where, ": completion status"});
    hsl_tb_log::equal(entry.error_code(), first_code, {where, ": completion error code"});
    hsl_tb_log::equal(entry.error_class(), first_class, {where, ": completion error class"});
    hsl_tb_log::equal(entry.phase(), expect_phase, {where, ": completion phase"});
    hsl_tb_log::equal(entry.first_failed(), first_failed < 0 ? 32'hFFFF_FFFF : first_failed, {
                      where, ": first failed tile"});
    hsl_tb_log::equal(entry.tiles_done(), job.tiles.size(), {where, ": tiles finished"});
    hsl_tb_log::equal(entry.tiles_failed(), failed, {where, ": tiles failed"});
    hsl_tb_log::equal(entry.record_bytes(), bytes, {where, ": record bytes"});
    hsl_tb_log::equal(entry.sq_index(), job.sq_index, {where, ": submission index"});
    if (entry.status() != 0) hsl_tb_cover_points::add_error(entry.error_class(), 0);
  endfunction

  // A job that failed as a whole: bad descriptor, prefetch error or abort.
  // Records that an aborted job wrote before the abort must be whole and right.
  function void check_failed_job(hsl_tb_job job, hsl_tb_completion entry, bit expect_phase,
                                 string where);
    longint bytes = 0;
    int written = 0;
    int failed = 0;
    int first_failed = -1;
    foreach (job.tiles[t]) begin
      longint bad;
      bit landed = job.job_status == 4 && !job.abort_before_start && !header_unwritten(job, t);
      job.has_record.push_back(landed);
      if (landed) begin
        hsl_tb_expect expected = expect_tile(job, t);
        bytes += check_record(job, t, expected, where);
        written++;
        if (expected.status != 0) begin
          failed++;
          if (first_failed < 0) first_failed = t;
        end
      end else if (!mem.guard_intact(job.record_address[t], 0, 64, bad))
        hsl_tb_log::fail($sformatf("%s tile %0d: header byte %0d written, no record expected",
                                   where, t, bad - job.record_address[t]));
      else if (job.job_status != 4 || job.abort_before_start) begin
        if (!mem.guard_intact(job.record_address[t], 0, job.record_slot[t], bad))
          hsl_tb_log::fail($sformatf("%s tile %0d: byte %0d of the record slot written", where, t,
                                     bad - job.record_address[t]));
      end
    end
    hsl_tb_log::equal(entry.job_tag(), job.tag, {where, ": completion tag"});
    hsl_tb_log::equal(entry.status(), job.job_status, {where, ": completion status"});
    hsl_tb_log::equal(entry.error_code(), job.job_code, {where, ": completion error code"});
    if (job.job_class >= 0)
      hsl_tb_log::equal(entry.error_class(), job.job_class, {where, ": completion error class"});
    hsl_tb_log::equal(entry.phase(), expect_phase, {where, ": completion phase"});
    hsl_tb_log::equal(entry.record_bytes(), bytes, {where, ": record bytes"});
    hsl_tb_log::equal(entry.sq_index(), job.sq_index, {where, ": submission index"});
    hsl_tb_cover_points::add_error(entry.error_class(), 1);
    if (job.job_status != 4 || job.abort_before_start) begin
      hsl_tb_log::equal(entry.tiles_done(), 0, {where, ": tiles finished without running"});
      hsl_tb_log::equal(entry.tiles_failed(), 0, {where, ": tiles failed without running"});
      hsl_tb_log::equal(entry.first_failed(), 32'hFFFF_FFFF, {
                        where, ": first failed tile without running"});
    end else begin
      // only tiles whose writeback was issued report, and each of them lands whole
      hsl_tb_log::equal(entry.tiles_done(), written, {where, ": tiles finished before the abort"});
      hsl_tb_log::equal(entry.tiles_failed(), failed, {where, ": tiles failed before the abort"});
      hsl_tb_log::equal(entry.first_failed(), first_failed < 0 ? 32'hFFFF_FFFF : first_failed, {
                        where, ": first failed tile before the abort"});
      $display("%s: aborted after %0d of %0d records, completion counts %0d finished", where,
               written, job.tiles.size(), entry.tiles_done());
    end
  endfunction
endclass

// ==========================================================================
// JOBS
// ==========================================================================

// One job as the host lays it out in memory, with the addresses it chose.
class hsl_tb_job;
  hsl_job_params params;
  hsl_bin_graph graph;
  hsl_tile tiles[$];
  int unsigned tag;
  int unsigned generation;
  int anchor_banks = 4;
  int ir_banks = 4;
  int seq_banks = 2;
  int topo_banks = 6;
  longint max_gap = 5000;
  int sq_index = -1;
  bit placed;
  int load_error[int];  // tile index to the error code its loads will get
  int load_error_class[int];
  int tile_desc_error[int];  // tile index to the error code of its descriptor read
  int record_error[int];  // tile index to the error code of a record write
  bit header_error[int];  // the record write error hits the header
  longint record_split[int];  // tile index to the record bytes placed before a 4 KB boundary
  longint image_bytes_override = -1;  // descriptor size, the image padded with zeros

  // EXPECTED JOB OUTCOME
  int job_status = 0;  // 0 from the tiles, else BUS_ERROR, ABORTED or BAD_DESC
  int job_code;
  int job_class = -1;  // -1 leaves the class unchecked
  bit abort_before_start;  // an aborted job that must not have run
  bit has_record[$];  // filled by the scoreboard

  // PLACEMENT
  longint bin_address = -1;
  longint bin_size;
  longint tile_table_address;
  longint anchor_address[$];
  longint query_address[$];
  longint record_address[$];
  int record_capacity[$];  // 32 B units
  longint record_slot[$];  // bytes reserved, guard included

  function new(hsl_job_params params, hsl_bin_graph graph, int unsigned tag);
    this.params = params;
    this.graph = graph;
    this.tag = tag;
    params.job_tag = tag;
    params.max_gap = max_gap;
  endfunction

  function void add_tile(hsl_tile tile);
    tile.tile_index = tiles.size();
    tiles.push_back(tile);
  endfunction

  // Room for the model's record plus a margin, since the design may pick
  // another optimal alignment with more CIGAR runs.
  function int default_capacity(hsl_tile tile);
    hsl_model  model = new(params, graph);
    hsl_record rec = model.map_tile(tile);
    return int'(rec.bytes() / 32) + 8;
  endfunction

  // Writes the image, the tile table, anchors and queries, and guards the record slots.
  function void place(hsl_tb_mem mem, hsl_tb_alloc alloc, hsl_tb_axi_monitor monitor,
                      bit reuse_image = 0);
    byte unsigned bytes[$];
    placed = 1;
    params.max_gap = max_gap;
    params.job_tag = tag;
    params.ir_banks = ir_banks;

    if (!reuse_image) begin
      hsl_tb_image::encode_bin(graph, bytes);
      while (bytes.size() < image_bytes_override) bytes.push_back(8'h00);
      bin_size = bytes.size();
      bin_address = alloc.take(bin_size, 4096);
      mem.write_bytes(bin_address, bytes);
      if (monitor != null) monitor.add_range(bin_address, bin_size, 5);
    end

    tile_table_address = alloc.take(32 * tiles.size());
    if (monitor != null) monitor.add_range(tile_table_address, 32 * tiles.size(), 2);
    foreach (tiles[t]) begin
      hsl_tile tile = tiles[t];
      bit [255:0] descriptor = '0;
      int capacity = (record_capacity.size() > t) ? record_capacity[t] : default_capacity(tile);
      longint slot = 32 * longint'(capacity) + 256;

      hsl_tb_image::encode_anchors(tile, bytes);
      anchor_address.push_back(alloc.take(bytes.size()));
      mem.write_bytes(anchor_address[t], bytes);
      if (monitor != null) monitor.add_range(anchor_address[t], bytes.size(), 3);

      hsl_tb_image::pack_bases(tile.query, bytes);
      query_address.push_back(alloc.take(bytes.size()));
      mem.write_bytes(query_address[t], bytes);
      if (monitor != null) monitor.add_range(query_address[t], bytes.size(), 4);

      if (record_capacity.size() <= t) record_capacity.push_back(capacity);
      if (record_split.exists(t)) begin
        longint boundary = (alloc.next_address + 4095) / 4096 * 4096;
        if (boundary - record_split[t] < alloc.next_address) boundary += 4096;
        alloc.next_address = boundary - record_split[t];
      end
      record_address.push_back(alloc.take(slot));
      record_slot.push_back(slot);
      mem.guard(record_address[t], slot);
      if (monitor != null) monitor.add_range(record_address[t], slot, 6);

      descriptor[31:0] = tile.read_id;
      descriptor[63:32] = tile.query.size();
      descriptor[103:64] = anchor_address[t][39:0];
      descriptor[116:104] = tile.anchors.size();
      descriptor[167:128] = query_address[t][39:0];
      descriptor[231:192] = record_address[t][39:0];
      descriptor[255:232] = record_capacity[t];
      mem.write_word(tile_table_address + 32 * t, descriptor, '1);
    end
  endfunction

  // Writes this job's image over an earlier one at the same address.
  function void rewrite_image(hsl_tb_mem mem, longint address);
    byte unsigned bytes[$];
    hsl_tb_image::encode_bin(graph, bytes);
    while (bytes.size() < image_bytes_override) bytes.push_back(8'h00);
    bin_address = address;
    bin_size = bytes.size();
    mem.write_bytes(bin_address, bytes);
  endfunction

  // Expected completion of a job that fails as a whole.
  function void expect_job(int status, int code, int error_class = -1, bit before_start = 1);
    job_status = status;
    job_code = code;
    job_class = error_class;
    abort_before_start = before_start;
  endfunction

  function bit [511:0] descriptor();
    bit [511:0] bits = '0;
    bits[31:0] = tag;
    bits[47:32] = tiles.size();
    bits[55:48] = params.k;
    bits[63:56] = params.kgc;
    bits[103:64] = bin_address[39:0];
    bits[159:128] = bin_size[31:0];
    bits[191:160] = generation;
    bits[231:192] = tile_table_address[39:0];
    bits[263:256] = anchor_banks;
    bits[271:264] = ir_banks;
    bits[279:272] = seq_banks;
    bits[287:280] = topo_banks;
    bits[303:288] = params.gamma;
    bits[319:304] = params.max_gap;
    bits[327:320] = params.x;
    bits[335:328] = params.o1;
    bits[343:336] = params.e1;
    bits[351:344] = params.o2;
    bits[359:352] = params.e2;
    bits[367:360] = params.factor;
    bits[375:368] = params.rho_c;
    bits[383:376] = params.rho_p;
    bits[415:384] = params.min_score[31:0];
    bits[431:416] = params.slack;
    return bits;
  endfunction
endclass

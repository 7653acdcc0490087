// ==========================================================================
// REPORTING
// ==========================================================================

class hsl_tb_log;
  static int errors;
  static int checks;
  static bit quiet;  // counts failures without reporting them, for checks of the checkers
  static int quiet_errors;

  static function void check(bit condition, string message);
    if (quiet) begin
      if (!condition) quiet_errors++;
      return;
    end
    checks++;
    if (!condition) begin
      errors++;
`ifdef VERILATOR
      // This simulator stops at the first $error, so failures are printed instead
      // and every remaining check still reports.
      $display("%%Error: %s", message);
`else
      $error("%s", message);
`endif
    end
  endfunction

  static function void equal(longint actual, longint expected, string message);
    check(actual == expected, $sformatf("%s: got %0d, expected %0d", message, actual, expected));
  endfunction

  static function void fail(string message);
    check(0, message);
  endfunction

  // A missed figure of the requirements is tagged with the target's name, so
  // that dv/known_failures.list can allow that miss alone for its row.
  static function void target(bit met, string target_name, string message);
    check(met, {"TARGET-MISS ", target_name, ": ", message});
  endfunction
endclass

// ==========================================================================
// RANDOM NUMBERS
// ==========================================================================

// Own generator so that a seed gives the same stimulus in both simulators.
class hsl_tb_random;
  longint unsigned state;

  function new(int unsigned seed);
    state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(next());
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return int'(state >> 16);
  endfunction

  // Uniform in [0, limit).
  function int below(int limit);
    if (limit <= 1) return 0;
    return int'(next() % limit);
  endfunction

  function int range(int lo, int hi);
    return lo + below(hi - lo + 1);
  endfunction

  // True with the given chance in percent.
  function bit chance(int percent);
    return below(100) < percent;
  endfunction

  function byte unsigned base();
    return byte'(below(4));
  endfunction

  // Length around a mean, uniform over half to three halves of it.
  function int around(int mean, int max_value);
    int value = range(mean / 2, mean + mean / 2);
    if (value < 1) value = 1;
    if (value > max_value) value = max_value;
    return value;
  endfunction
endclass

// ==========================================================================
// SPARSE MEMORY
// ==========================================================================

// Byte-addressed memory kept as 32 B words. Unwritten words read as FILL.
class hsl_tb_mem;
  bit [255:0] words[longint];
  bit [255:0] fill = '0;

  function bit [255:0] read_word(longint address);
    longint key = address >> 5;
    if (words.exists(key)) return words[key];
    return fill;
  endfunction

  function void write_word(longint address, bit [255:0] data, bit [31:0] strobes);
    bit [255:0] word = read_word(address);
    for (int n = 0; n < 32; n++) if (strobes[n]) word[8*n+:8] = data[8*n+:8];
    words[address>>5] = word;
  endfunction

  function byte unsigned read_byte(longint address);
    bit [255:0] word = read_word(address);
    return word[8*(address&31)+:8];
  endfunction

  function void write_byte(longint address, byte unsigned data);
    bit [255:0] word = read_word(address);
    word[8*(address&31)+:8] = data;
    words[address>>5] = word;
  endfunction

  function void write_bytes(longint address, byte unsigned data[$]);
    foreach (data[n]) write_byte(address + n, data[n]);
  endfunction

  function longint unsigned read_bits(longint address, int bytes);
    longint unsigned value = 0;
    for (int n = bytes - 1; n >= 0; n--) value = (value << 8) | read_byte(address + n);
    return value;
  endfunction

  function int unsigned read32(longint address);
    return int'(read_bits(address, 4));
  endfunction

  function void write32(longint address, int unsigned value);
    for (int n = 0; n < 4; n++) write_byte(address + n, byte'(value >> (8 * n)));
  endfunction

  // Fills a range with a pattern that a design write can be told apart from.
  function void guard(longint address, longint bytes);
    for (longint n = 0; n < bytes; n++) write_byte(address + n, byte'(8'hA5 ^ n[7:0]));
  endfunction

  // Checks the pattern of guard(address, ...) from byte offset first on.
  function bit guard_intact(longint address, longint first, longint bytes,
                            output longint first_bad);
    for (longint n = first; n < bytes; n++)
    if (read_byte(address + n) != byte'(8'hA5 ^ n[7:0])) begin
      first_bad = address + n;
      return 0;
    end
    return 1;
  endfunction

  function void clear();
    words.delete();
  endfunction
endclass

// Bump allocator for memory regions, each 32 B aligned.
class hsl_tb_alloc;
  longint next_address;

  function new(longint base);
    next_address = base;
  endfunction

  function longint take(longint bytes, longint align = 32);
    longint address = (next_address + align - 1) / align * align;
    next_address = address + bytes;
    return address;
  endfunction
endclass

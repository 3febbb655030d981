// Shared testbench helpers

// Bulk randomness comes from our own xorshift generator so that both simulators draw the same
// sequence from one seed.
class erf_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    reseed(seed);
  endfunction

  function void reseed(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // value in lo .. hi
  function int range(int lo, int hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = longint'(hi - lo + 1);
    return lo + int'(next() % span);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction
endclass

class erf_log;
  static int errors;
  static int checks;
  static int max_errors = 30;

  static function void error(string text);
    errors++;
    if (errors <= max_errors) $error("%s", text);
    if (errors == max_errors) $display("[tb] further errors are counted but not printed");
  endfunction

  static function void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  static function void note(string text);
    $display("[tb %0t] %s", $time, text);
  endfunction
endclass

// CRC-32C over the data bytes of a page, for the invariant that success implies a good CRC
function automatic bit [31:0] erf_crc32c(const ref byte unsigned data[], input int count);
  bit [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int i = 0; i < count; i++) begin
    crc ^= 32'(data[i]);
    for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
  end
  return crc ^ 32'hFFFF_FFFF;
endfunction

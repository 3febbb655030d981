// Random numbers and error log

// Our own xorshift generator, so that both simulators draw the same sequence from one seed
class erf_hd_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'hD1B5_4A32_D192_ED03;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(next() % longint'(longint'(high) - longint'(low) + 64'sd1));
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction
endclass

class erf_hd_tb_log;
  static int errors;
  static int checks;
  static int shown_limit = 20;

  static function void error(string message);
    errors++;
    if (errors <= shown_limit) $display("ERROR [%0t] %s", $time, message);
    else if (errors == shown_limit + 1) $display("ERROR further errors are counted but not shown");
  endfunction

  static function void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction

  static function void note(string message);
    $display("[tb %0t] %s", $time, message);
  endfunction
endclass

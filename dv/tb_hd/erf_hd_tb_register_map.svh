// Register map: the specification's registers and windows at the addresses of sw/erf_hd_regs.h

// One register as the specification gives it, with the header macros of its address and fields
class erf_hd_tb_reg;
  string        name;
  bit    [15:0] offset;
  string        access;
  bit    [31:0] reset;
  string        address_macro;
  int           address_index;
  string        field_names   [$];
  int           field_msb     [$];
  int           field_lsb     [$];
  string        mask_macros   [$];
  string        shift_macros  [$];

  function new(string name, bit [15:0] offset, string access, bit [31:0] reset, string address_macro,
               int address_index = -1);
    this.name = name;
    this.offset = offset;
    this.access = access;
    this.reset = reset;
    this.address_macro = address_macro;
    this.address_index = address_index;
  endfunction

  function void field(string field_name, int msb, int lsb, string mask_macro, string shift_macro = "");
    field_names.push_back(field_name);
    field_msb.push_back(msb);
    field_lsb.push_back(lsb);
    mask_macros.push_back(mask_macro);
    shift_macros.push_back(shift_macro);
  endfunction

  // every bit that some field holds
  function bit [31:0] bits();
    bit [31:0] all = '0;
    foreach (field_msb[i]) for (int b = field_lsb[i]; b <= field_msb[i]; b++) all[b] = 1'b1;
    return all;
  endfunction
endclass

class erf_hd_tb_register_map;
  virtual erf_hd_tb_ctl_if ctl;
  erf_hd_tb_env env;
  erf_hd_tb_apb apb;
  int circ;
  erf_hd_tb_reg registers[$];

  // ERR_CAUSE bits 0 to 3, outcomes 0 to 6 and stop rules 0 to 3
  string cause_names[4] = '{"TABLE_REFUSED", "ENABLE_REFUSED", "LENGTH", "BAD_ACCESS"};
  string outcome_names[7] = '{"CLEAN", "CORRECTED", "UNCORRECTABLE", "CRC_MISMATCH", "ERASED", "ALL_ZERO", "LENGTH"};
  string stop_names[4] = '{"NONE", "ZERO_SYNDROME", "NO_PROGRESS", "ITER_CAP"};

  // status record fields, record bits msb:lsb
  string record_names[9] = '{
      "TAG",
      "OUTCOME",
      "STOP",
      "ITERATIONS",
      "WEIGHT_IN",
      "WEIGHT_OUT",
      "FLIPS_UP",
      "FLIPS_DOWN",
      "BEATS"
  };
  int record_msb[9] = '{15, 18, 20, 25, 44, 60, 79, 95, 111};
  int record_lsb[9] = '{0, 16, 19, 21, 32, 48, 64, 80, 96};

  bit [31:0] column_written[576];

  function new(erf_hd_tb_env env, virtual erf_hd_tb_ctl_if ctl, int circ);
    this.env  = env;
    this.apb  = env.apb;
    this.ctl  = ctl;
    this.circ = circ;
  endfunction

  // header access
  function bit [63:0] header(string macro);
    longint unsigned value;
    if (erf_hd_header_constant(macro, value) == 0)
      erf_hd_tb_log::error($sformatf("the register header has no %s", macro));
    return value;
  endfunction

  function bit [31:0] header_macro(string macro, int unsigned a, int unsigned b = 0);
    int unsigned value;
    if (erf_hd_header_macro(macro, a, b, value) == 0)
      erf_hd_tb_log::error($sformatf("the register header has no %s", macro));
    return value;
  endfunction

  // a word address of the header, which must fit the 13-bit APB address
  function bit [15:0] header_address(string macro, int index = -1, int unsigned b = 0);
    bit [63:0] value = index >= 0 ? 64'(header_macro(macro, index, b)) : header(macro);
    erf_hd_tb_log::check(value < 64'h2000, $sformatf(
                         "%s(%0d) gives 0x%0h, past the 13-bit APB address", macro, index, value));
    return value[15:0];
  endfunction

  function bit [15:0] address_of(erf_hd_tb_reg entry);
    return header_address(entry.address_macro, entry.address_index);
  endfunction

  function erf_hd_tb_reg find(string name);
    foreach (registers[r]) if (registers[r].name == name) return registers[r];
    erf_hd_tb_log::error({"no register ", name, " in the test's map"});
    return registers[0];
  endfunction

  function bit [15:0] reg_address(string name);
    return address_of(find(name));
  endfunction

  function bit [31:0] field_bits(int msb, int lsb);
    bit [31:0] mask = '0;
    for (int b = lsb; b <= msb; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  // groups per iteration G, from the sizes table
  function int groups();
    case (circ)
      64: return 9;
      128: return 18;
      default: return 36;
    endcase
  endfunction

  function bit [31:0] build_value();
    return 32'(circ) | (32'd6 << 12) | (32'(groups()) << 16);
  endfunction

  function bit [31:0] default_threshold(int iteration);
    return iteration == 0 ? 32'd4 : 32'd3;
  endfunction

  function erf_hd_tb_reg add(string name, bit [15:0] offset, string access, bit [31:0] reset, string macro,
                             int index = -1);
    erf_hd_tb_reg entry = new(name, offset, access, reset, macro, index);
    registers.push_back(entry);
    return entry;
  endfunction

  // registers as the specification lists them, without the SCHEDULE and COLUMN windows
  function void specification();
    erf_hd_tb_reg entry;
    entry = add("ID", 16'h000, "RO", 32'h4844_4310, "ERF_HD_REG_ID");
    entry.field("IDENTIFIER", 31, 8, "ERF_HD_ID_IDENTIFIER_MASK", "ERF_HD_ID_IDENTIFIER_SHIFT");
    entry.field("MAJOR", 7, 4, "ERF_HD_ID_MAJOR_MASK", "ERF_HD_ID_MAJOR_SHIFT");
    entry.field("MINOR", 3, 0, "ERF_HD_ID_MINOR_MASK", "ERF_HD_ID_MINOR_SHIFT");
    entry = add("BUILD", 16'h004, "RO", build_value(), "ERF_HD_REG_BUILD");
    entry.field("CIRC", 8, 0, "ERF_HD_BUILD_CIRC_MASK", "ERF_HD_BUILD_CIRC_SHIFT");
    entry.field("STALE", 15, 12, "ERF_HD_BUILD_STALE_MASK", "ERF_HD_BUILD_STALE_SHIFT");
    entry.field("GROUPS", 21, 16, "ERF_HD_BUILD_GROUPS_MASK", "ERF_HD_BUILD_GROUPS_SHIFT");
    entry = add("CTRL", 16'h008, "CTRL", 32'h0, "ERF_HD_REG_CTRL");
    entry.field("ENABLE", 0, 0, "ERF_HD_CTRL_ENABLE");
    entry = add("STATUS", 16'h00C, "RO", 32'h4, "ERF_HD_REG_STATUS");
    entry.field("ENABLED", 0, 0, "ERF_HD_STATUS_ENABLED");
    entry.field("CODE_VALID", 1, 1, "ERF_HD_STATUS_CODE_VALID");
    entry.field("EMPTY", 2, 2, "ERF_HD_STATUS_EMPTY");
    entry.field("frames inside", 6, 4, "ERF_HD_STATUS_FRAMES_MASK", "ERF_HD_STATUS_FRAMES_SHIFT");
    entry = add("CODE_VALID", 16'h010, "CODE_VALID", 32'h0, "ERF_HD_REG_CODE_VALID");
    entry.field("loaded", 0, 0, "ERF_HD_CODE_VALID_LOADED");
    entry = add("ITER_CAP", 16'h014, "ITER_CAP", 32'd20, "ERF_HD_REG_ITER_CAP");
    entry.field("cap", 4, 0, "ERF_HD_ITER_CAP_MASK");
    entry = add("ERASED_LIMIT", 16'h018, "RW", 32'h200, "ERF_HD_REG_ERASED_LIMIT");
    entry.field("limit", 15, 0, "ERF_HD_ERASED_LIMIT_MASK");
    entry = add("ZERO_LIMIT", 16'h01C, "RW", 32'h200, "ERF_HD_REG_ZERO_LIMIT");
    entry.field("limit", 15, 0, "ERF_HD_ZERO_LIMIT_MASK");
    entry = add("ERR_CAUSE", 16'h020, "RW1C", 32'h0, "ERF_HD_REG_ERR_CAUSE");
    foreach (cause_names[i]) entry.field(cause_names[i], i, i, {"ERF_HD_ERR_", cause_names[i]});
    entry = add("ERR_MASK", 16'h024, "RW", 32'h0, "ERF_HD_REG_ERR_MASK");
    foreach (cause_names[i]) entry.field(cause_names[i], i, i, {"ERF_HD_ERR_", cause_names[i]});
    entry = add("STAT_CLEAR", 16'h028, "WO", 32'h0, "ERF_HD_STAT_CLEAR");
    for (int o = 0; o < 7; o++) begin
      entry = add($sformatf("STAT_OUTCOME[%0d]", o), 16'h040 + 16'(4 * o), "RO", 32'h0, "ERF_HD_STAT_OUTCOME", o);
      entry.field("frames", 31, 0, "");
    end
    entry = add("STAT_ITERATIONS", 16'h060, "RO", 32'h0, "ERF_HD_STAT_ITERATIONS");
    entry.field("iterations", 31, 0, "");
    entry = add("STAT_IN_STALL", 16'h064, "RO", 32'h0, "ERF_HD_STAT_IN_STALL");
    entry.field("cycles", 31, 0, "");
    entry = add("STAT_OUT_HOLD", 16'h068, "RO", 32'h0, "ERF_HD_STAT_OUT_HOLD");
    entry.field("cycles", 31, 0, "");
    entry = add("STAT_DROPPED", 16'h06C, "RO", 32'h0, "ERF_HD_STAT_DROPPED");
    entry.field("beats", 31, 0, "");
  endfunction

  function void constant(string macro, bit [63:0] expected);
    erf_hd_tb_log::check(header(macro) == expected, $sformatf(
                         "%s is 0x%0h, the specification gives 0x%0h", macro, header(macro), expected));
  endfunction

  function void field_check(string mask_macro, string shift_macro, int msb, int lsb);
    erf_hd_tb_log::check(header(mask_macro) == 64'(field_bits(msb, lsb)), $sformatf(
                         "%s is 0x%0h, the specification gives bits %0d:%0d", mask_macro, header(mask_macro), msb, lsb
                         ));
    if (shift_macro != "") constant(shift_macro, lsb);
  endfunction

  // 1 and a message when the header's word differs from base + 4 * index
  function int window_word(string macro, bit [15:0] base, int index, int a, int b = 0);
    bit [15:0] expected = base + 16'(4 * index);
    bit [31:0] address = header_macro(macro, a, b);
    if (address == 32'(expected)) return 0;
    erf_hd_tb_log::error($sformatf(
                         "%s(%0d, %0d) is 0x%04h, the window rule gives 0x%04h", macro, a, b, address, expected));
    return 1;
  endfunction

  // header against specification, without the bus
  task header_fields();
    int wrong;
    bit [31:0] union_bits;

    foreach (registers[r]) begin
      erf_hd_tb_reg entry = registers[r];
      erf_hd_tb_log::check(
          address_of(entry) == entry.offset, $sformatf(
          "header address of %s is 0x%03h, the specification gives 0x%03h", entry.name, address_of(entry), entry.offset
          ));
      foreach (entry.field_names[f]) begin
        if (entry.mask_macros[f] == "") continue;
        field_check(entry.mask_macros[f], entry.shift_macros[f], entry.field_msb[f], entry.field_lsb[f]);
      end
    end

    // values, reset values and counts
    constant("ERF_HD_ID_VALUE", 32'h4844_4310);
    constant("ERF_HD_ID_IDENTIFIER_VALUE", 32'h48_4443);
    constant("ERF_HD_ID_MAJOR_VALUE", 1);
    constant("ERF_HD_ID_MINOR_VALUE", 0);
    constant("ERF_HD_STALE", 6);
    erf_hd_tb_log::check(header_macro("ERF_HD_GROUPS", 64) == 9 && header_macro("ERF_HD_GROUPS", 128
                         ) == 18 && header_macro("ERF_HD_GROUPS", 256) == 36,
                         "ERF_HD_GROUPS differs from the sizes table");
    constant("ERF_HD_RESET_STATUS", 32'h4);
    constant("ERF_HD_RESET_ITER_CAP", 32'd20);
    constant("ERF_HD_RESET_ERASED_LIMIT", 32'h200);
    constant("ERF_HD_RESET_ZERO_LIMIT", 32'h200);
    constant("ERF_HD_RESET_THRESHOLD_FIRST", 4);
    constant("ERF_HD_RESET_THRESHOLD", 3);
    for (int i = 0; i < 32; i++) begin
      erf_hd_tb_log::check(header_macro("ERF_HD_RESET_SCHEDULE", i) == default_threshold(i), $sformatf(
                           "ERF_HD_RESET_SCHEDULE(%0d) is %0d, the default schedule gives %0d",
                           i,
                           header_macro(
                               "ERF_HD_RESET_SCHEDULE", i
                           ),
                           default_threshold(
                               i
                           )
                           ));
    end
    union_bits = '0;
    foreach (cause_names[i]) union_bits |= 32'(header({"ERF_HD_ERR_", cause_names[i]}));
    erf_hd_tb_log::check(union_bits == 32'hF, "the ERF_HD_ERR_ bits are not the four causes");
    constant("ERF_HD_ERR_ALL", 32'hF);
    constant("ERF_HD_STAT_MAX", 32'hFFFF_FFFF);
    constant("ERF_HD_OUTCOMES", 7);
    constant("ERF_HD_SCHEDULE_ENTRIES", 32);
    constant("ERF_HD_COLUMN_ENTRIES", 576);
    constant("ERF_HD_BLOCK_COLUMNS", 144);
    constant("ERF_HD_LAYERS", 16);
    foreach (outcome_names[o]) constant({"ERF_HD_OUT_", outcome_names[o]}, o);
    foreach (stop_names[s]) constant({"ERF_HD_STOP_", stop_names[s]}, s);

    // windows and their entries
    constant("ERF_HD_WIN_STAT_OUTCOME", 16'h040);
    constant("ERF_HD_WIN_SCHEDULE", 16'h100);
    constant("ERF_HD_WIN_COLUMN", 16'h1000);
    wrong = 0;
    for (int o = 0; o < 7; o++) wrong += window_word("ERF_HD_STAT_OUTCOME", 16'h040, o, o);
    for (int i = 0; i < 32; i++) wrong += window_word("ERF_HD_SCHEDULE_WORD", 16'h100, i, i);
    for (int e = 0; e < 576; e++) wrong += window_word("ERF_HD_COLUMN_WORD", 16'h1000, e, e);
    for (int c = 0; c < 144; c++)
      for (int k = 0; k < 4; k++) wrong += window_word("ERF_HD_COLUMN_ENTRY_WORD", 16'h1000, 4 * c + k, c, k);
    erf_hd_tb_log::check(wrong == 0, $sformatf("%0d word addresses of the header differ from the window rules", wrong));
    field_check("ERF_HD_SCHEDULE_THRESHOLD_MASK", "", 2, 0);
    field_check("ERF_HD_COLUMN_SHIFT_MASK", "ERF_HD_COLUMN_SHIFT_SHIFT", 7, 0);
    field_check("ERF_HD_COLUMN_LAYER_MASK", "ERF_HD_COLUMN_LAYER_SHIFT", 11, 8);
    for (int layer = 0; layer < 16; layer++) begin
      bit [31:0] entry = header_macro("ERF_HD_COLUMN_ENTRY", layer, 255 - 13 * layer);
      erf_hd_tb_log::check(entry == ((32'(layer) << 8) | 32'(255 - 13 * layer)), $sformatf(
                           "ERF_HD_COLUMN_ENTRY(%0d, %0d) is 0x%08h", layer, 255 - 13 * layer, entry));
    end

    // stream sideband and status record
    constant("ERF_HD_TUSER_FIRST", 1);
    constant("ERF_HD_TUSER_TAG_SHIFT", 1);
    constant("ERF_HD_TUSER_RECORD_SHIFT", 1);
    foreach (record_names[f]) begin
      constant({"ERF_HD_REC_", record_names[f], "_SHIFT"}, record_lsb[f]);
      constant({"ERF_HD_REC_", record_names[f], "_WIDTH"}, record_msb[f] - record_lsb[f] + 1);
    end
    constant("ERF_HD_REC_BEATS_MAX", 16'hFFFF);
    record_macros();
  endtask

  // The header's extraction macros take each field, all ones, out of a record of that field alone.
  function void record_macros();
    foreach (record_names[f]) begin
      bit [127:0] record = '0;
      int unsigned value;
      for (int b = record_lsb[f]; b <= record_msb[f]; b++) record[b] = 1'b1;
      void'(erf_hd_header_record(record_names[f], record[63:0], record[127:64], value));
      erf_hd_tb_log::check(value == field_bits(record_msb[f] - record_lsb[f], 0), $sformatf(
                           "ERF_HD_REC_%s of a record with bits %0d:%0d set gives 0x%0h",
                           record_names[f],
                           record_msb[f],
                           record_lsb[f],
                           value
                           ));
      record = ~record;
      void'(erf_hd_header_record(record_names[f], record[63:0], record[127:64], value));
      erf_hd_tb_log::check(value == 0, $sformatf(
                           "ERF_HD_REC_%s of a record with only bits %0d:%0d clear gives 0x%0h",
                           record_names[f],
                           record_msb[f],
                           record_lsb[f],
                           value
                           ));
    end
  endfunction

  function bit [31:0] header_field(bit [31:0] value, string field);
    return 32'((value & header({field, "_MASK"})) >> header({field, "_SHIFT"}));
  endfunction

  task expect_cause(bit [31:0] expected, string what);
    apb.read_check(reg_address("ERR_CAUSE"), expected, '1, {"ERR_CAUSE after ", what});
    apb.write(reg_address("ERR_CAUSE"), 32'hFFFF_FFFF, 1'b0);
  endtask

  // bus: every register and SCHEDULE entry at its reset value
  task reset_values(string when);
    bit [31:0] value;
    foreach (registers[r]) begin
      erf_hd_tb_reg entry = registers[r];
      apb.read(address_of(entry), value);
      erf_hd_tb_log::check(value == entry.reset, $sformatf(
                           "%s reads 0x%08h %s, the specification gives 0x%08h", entry.name, value, when, entry.reset));
    end
    for (int i = 0; i < 32; i++) begin
      apb.read_check(header_address("ERF_HD_SCHEDULE_WORD", i), default_threshold(i), '1, $sformatf(
                     "SCHEDULE[%0d] %s", i, when));
    end
  endtask

  // bus: the fields of ID, BUILD and STATUS through the header's masks and shifts
  task read_fields();
    bit [31:0] value;
    apb.read(reg_address("ID"), value);
    erf_hd_tb_log::check(header_field(value, "ERF_HD_ID_IDENTIFIER") == 32'h48_4443, "ID identifier is not \"HDC\"");
    erf_hd_tb_log::check(header_field(value, "ERF_HD_ID_MAJOR") == 1, "ID major version is not 1");
    erf_hd_tb_log::check(header_field(value, "ERF_HD_ID_MINOR") == 0, "ID minor version is not 0");
    apb.read(reg_address("BUILD"), value);
    erf_hd_tb_log::check(header_field(value, "ERF_HD_BUILD_CIRC") == circ, "BUILD.CIRC differs from the build");
    erf_hd_tb_log::check(header_field(value, "ERF_HD_BUILD_STALE") == 6, "BUILD.STALE is not 6");
    erf_hd_tb_log::check(header_field(value, "ERF_HD_BUILD_GROUPS") == groups(), "BUILD groups differ from G");
    apb.read(reg_address("STATUS"), value);
    erf_hd_tb_log::check((value & header("ERF_HD_STATUS_EMPTY")) != 0, "STATUS.EMPTY clear after reset");
    erf_hd_tb_log::check((value & (header("ERF_HD_STATUS_ENABLED") | header("ERF_HD_STATUS_CODE_VALID"))) == 0,
                         "STATUS.ENABLED or CODE_VALID set after reset");
    erf_hd_tb_log::check(header_field(value, "ERF_HD_STATUS_FRAMES") == 0, "STATUS counts frames after reset");
  endtask

  // bus: read-only, read-write, write-only and write-one-to-clear registers, and the refusals of the table
  task access_kinds();
    bit [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0, 32'h5A5A_5A5A, 32'hA5A5_A5A5};
    bit [31:0] access_bit = header("ERF_HD_ERR_BAD_ACCESS");
    bit [31:0] value, previous;
    apb.write(reg_address("ERR_CAUSE"), 32'hFFFF_FFFF, 1'b0);
    foreach (registers[r]) begin
      erf_hd_tb_reg entry = registers[r];
      bit [15:0] address = address_of(entry);
      case (entry.access)
        "RO": begin
          apb.read(address, previous);
          apb.write(address, ~previous, 1'b1);
          apb.read_check(address, previous, '1, {entry.name, " after a refused write"});
          expect_cause(access_bit, {"a write to ", entry.name});
        end
        "RW", "ITER_CAP": begin
          foreach (patterns[p]) begin
            bit refused = entry.access == "ITER_CAP" && (patterns[p] & entry.bits()) == 0;
            apb.read(address, previous);
            apb.write(address, patterns[p], refused);
            apb.read_check(address, refused ? previous : patterns[p] & entry.bits(), '1, $sformatf(
                           "%s written with 0x%08h", entry.name, patterns[p]));
            if (refused) expect_cause(access_bit, {"writing 0 to ", entry.name});
          end
          apb.write(address, entry.reset, 1'b0);
          apb.write(address, ~entry.reset, 1'b1, 4'h7);
          apb.write(address, ~entry.reset, 1'b1, 4'h0);
          apb.read_check(address, entry.reset, '1, {entry.name, " after refused partial writes"});
          expect_cause(access_bit, {"partial writes to ", entry.name});
        end
        "WO": begin
          apb.write(address, 32'hFFFF_FFFF, 1'b0);
          apb.write(address, 32'h0, 1'b0);
          apb.read_check(address, 32'h0, '1, {entry.name, " reads as zero"});
        end
        "RW1C": begin
          apb.write(address, 32'hFFFF_FFFF, 1'b0);
          apb.read_check(address, 32'h0, '1, {entry.name, " after clearing nothing"});
        end
        "CTRL", "CODE_VALID": ;  // in control()
        default: erf_hd_tb_log::error({"unknown access kind ", entry.access});
      endcase
    end

    // distinct values in every plain read-write register at once, so that no two decode to one
    foreach (registers[r]) begin
      if (registers[r].access inside {"RW", "ITER_CAP"}) apb.write(address_of(registers[r]), distinct_value(r), 1'b0);
    end
    foreach (registers[r]) begin
      erf_hd_tb_reg entry = registers[r];
      if (!(entry.access inside {"RW", "ITER_CAP"})) continue;
      apb.read_check(address_of(entry), distinct_value(r) & entry.bits(), '1, {entry.name, " among the others"});
    end
    foreach (registers[r]) begin
      if (registers[r].access inside {"RW", "ITER_CAP"}) apb.write(address_of(registers[r]), registers[r].reset, 1'b0);
    end

    // address bits 1:0 are ignored
    apb.write(reg_address("ERASED_LIMIT") + 16'd3, 32'h1234, 1'b0);
    apb.read_check(reg_address("ERASED_LIMIT") + 16'd1, 32'h1234, '1, "ERASED_LIMIT at a byte address");
    apb.read_check(reg_address("ZERO_LIMIT"), 32'h200, '1, "ZERO_LIMIT after a byte-address write to ERASED_LIMIT");
    apb.write(reg_address("ERASED_LIMIT"), 32'h200, 1'b0);
  endtask

  function bit [31:0] distinct_value(int index);
    return 32'(index + 1) * 32'h0101_0101 + 32'h0102_0304;
  endfunction

  // bus: CTRL and CODE_VALID with their own refusals, ERR_CAUSE, ERR_MASK and irq
  task control();
    bit [15:0] ctrl = reg_address("CTRL");
    bit [15:0] code_valid = reg_address("CODE_VALID");
    bit [15:0] status = reg_address("STATUS");
    bit [15:0] cause = reg_address("ERR_CAUSE");
    bit [15:0] mask = reg_address("ERR_MASK");
    bit [31:0] enable = header("ERF_HD_CTRL_ENABLE");
    bit [31:0] loaded = header("ERF_HD_CODE_VALID_LOADED");
    bit [31:0] table_bit = header("ERF_HD_ERR_TABLE_REFUSED");
    bit [31:0] schedule_before, column_before, unused;

    // enable refused without a loaded table
    apb.write(ctrl, ~enable, 1'b0);
    apb.read_check(ctrl, 32'h0, '1, "CTRL written with ENABLE clear");
    apb.write(ctrl, enable, 1'b1);
    apb.read_check(ctrl, 32'h0, '1, "CTRL after a refused enable");
    expect_cause(header("ERF_HD_ERR_ENABLE_REFUSED"), "enabling without a loaded table");

    // CODE_VALID accepted while disabled and empty, then CTRL
    apb.write(code_valid, ~loaded, 1'b0);
    apb.read_check(code_valid, 32'h0, '1, "CODE_VALID written with bit 0 clear");
    apb.write(code_valid, 32'hFFFF_FFFF, 1'b0);
    apb.read_check(code_valid, 32'h1, '1, "CODE_VALID written with ones");
    apb.read_check(status, 32'h6, '1, "STATUS with the table loaded");
    apb.write(ctrl, 32'hFFFF_FFFF, 1'b0);
    apb.read_check(ctrl, 32'h1, '1, "CTRL written with ones");
    apb.read_check(status, 32'h7, '1, "STATUS enabled");
    apb.write(ctrl, enable, 1'b1, 4'hE);
    expect_cause(header("ERF_HD_ERR_BAD_ACCESS"), "a partial write to CTRL");

    // table writes refused while enabled
    apb.read(header_address("ERF_HD_SCHEDULE_WORD", 5), schedule_before);
    apb.read(header_address("ERF_HD_COLUMN_WORD", 7), column_before);
    apb.write(code_valid, 32'h0, 1'b1);
    apb.write(header_address("ERF_HD_SCHEDULE_WORD", 5), ~schedule_before & 32'h7, 1'b1);
    apb.write(header_address("ERF_HD_COLUMN_WORD", 7), ~column_before & 32'hF3F, 1'b1);
    apb.read_check(code_valid, 32'h1, '1, "CODE_VALID after a refused write");
    apb.read_check(header_address("ERF_HD_SCHEDULE_WORD", 5), schedule_before, '1, "SCHEDULE[5] after a refused write");
    apb.read_check(header_address("ERF_HD_COLUMN_WORD", 7), column_before, '1, "COLUMN[7] after a refused write");
    expect_cause(table_bit, "table writes while enabled");

    // ERR_CAUSE keeps a cause through writes of zero and of the other bits, and irq follows ERR_MASK
    apb.write(code_valid, 32'h0, 1'b1);
    apb.read(16'h1FFC, unused, 1'b1);
    apb.write(ctrl, 32'h0, 1'b0);
    apb.write(ctrl, enable, 1'b0);
    apb.write(ctrl, 32'h0, 1'b0);
    apb.write(code_valid, 32'h0, 1'b0);
    apb.write(ctrl, enable, 1'b1);
    apb.read_check(cause, 32'hB, '1, "ERR_CAUSE with three causes");
    apb.write(cause, 32'h0, 1'b0);
    apb.read_check(cause, 32'hB, '1, "ERR_CAUSE after writing zero");
    foreach (cause_names[i]) begin
      bit [31:0] bit_value = header({"ERF_HD_ERR_", cause_names[i]});
      apb.write(mask, 32'hF & ~bit_value, 1'b0);
      @(posedge ctl.clk);
      erf_hd_tb_log::check(ctl.irq === (i != 2), $sformatf(
                           "irq %b with ERR_CAUSE 0xB and only %s unmasked", ctl.irq, cause_names[i]));
    end
    apb.write(mask, 32'hF, 1'b0);
    @(posedge ctl.clk);
    erf_hd_tb_log::check(ctl.irq === 1'b0, "irq high with every cause masked");
    apb.write(mask, 32'h0, 1'b0);
    apb.write(cause, table_bit, 1'b0);
    apb.read_check(cause, 32'hA, '1, "ERR_CAUSE after clearing TABLE_REFUSED");
    apb.write(cause, 32'hA, 1'b0);
    apb.read_check(cause, 32'h0, '1, "ERR_CAUSE after clearing the rest");
    @(posedge ctl.clk);
    erf_hd_tb_log::check(ctl.irq === 1'b0, "irq high with ERR_CAUSE clear");
  endtask

  // bus: every SCHEDULE and COLUMN entry, and a column write clearing CODE_VALID
  task windows();
    bit [15:0] code_valid = reg_address("CODE_VALID");
    bit [15:0] address;
    int wrong = 0;
    bit [31:0] value;

    for (int i = 0; i < 32; i++)
      apb.write(header_address("ERF_HD_SCHEDULE_WORD", i), 32'hFFFF_FFF8 | 32'((i * 5) % 8), 1'b0);
    for (int i = 0; i < 32; i++)
      apb.read_check(header_address("ERF_HD_SCHEDULE_WORD", i), 32'((i * 5) % 8), '1, $sformatf("SCHEDULE[%0d]", i));
    address = header_address("ERF_HD_SCHEDULE_WORD", 31);
    apb.write(address, 32'h0, 1'b1, 4'h1);
    apb.read_check(address, 32'((31 * 5) % 8), '1, "SCHEDULE[31] after a refused partial write");
    expect_cause(header("ERF_HD_ERR_BAD_ACCESS"), "a partial write to SCHEDULE");

    // the shift reads back modulo Z, and the bits above the layer are not kept
    apb.write(code_valid, 32'h1, 1'b0);
    for (int e = 0; e < 576; e++) begin
      int layer = (e * 7 + e / 16) % 16;
      int shift = (e * 37 + 11) % 256;
      value = (32'(layer) << header("ERF_HD_COLUMN_LAYER_SHIFT")) | (32'(shift) << header("ERF_HD_COLUMN_SHIFT_SHIFT"));
      apb.write(header_address("ERF_HD_COLUMN_WORD", e), value | 32'hA5A5_A000, 1'b0);
      column_written[e] = (32'(layer) << 8) | 32'(shift % circ);
      if (e == 0) apb.read_check(code_valid, 32'h0, '1, "CODE_VALID after a column write");
    end
    for (int e = 0; e < 576; e++) begin
      apb.read(header_address("ERF_HD_COLUMN_WORD", e), value);
      if (value != column_written[e]) begin
        wrong++;
        if (wrong <= 5)
          erf_hd_tb_log::error($sformatf("COLUMN[%0d] reads 0x%08h, written 0x%08h", e, value, column_written[e]));
      end
    end
    erf_hd_tb_log::check(wrong == 0, $sformatf("%0d of 576 column entries read back wrong", wrong));
    address = header_address("ERF_HD_COLUMN_WORD", 575);
    apb.write(address, 32'h0, 1'b1, 4'hB);
    apb.read_check(address, column_written[575], '1, "COLUMN[575] after a refused partial write");
    expect_cause(header("ERF_HD_ERR_BAD_ACCESS"), "a partial write to COLUMN");
    for (int i = 0; i < 32; i++) apb.write(header_address("ERF_HD_SCHEDULE_WORD", i), default_threshold(i), 1'b0);
  endtask

  // bus: one stray beat and one short packet, then the statistics, the record and STAT_CLEAR
  task traffic();
    erf_hd_tb_step_t step;
    erf_hd_tb_out_beat_t beat;
    bit [127:0] record;
    int beats_out = circ / 2;
    bit [31:0] tag = 32'hB3C5;

    apb.write(reg_address("CODE_VALID"), header("ERF_HD_CODE_VALID_LOADED"), 1'b0);
    apb.write(reg_address("CTRL"), header("ERF_HD_CTRL_ENABLE"), 1'b0);
    step.kind = STEP_BEAT;
    step.beat = '0;
    step.last = 1'b0;
    step.user = '0;
    env.source.send(step);
    step.last = 1'b1;
    step.user = 17'((tag << header("ERF_HD_TUSER_TAG_SHIFT")) | header("ERF_HD_TUSER_FIRST"));
    env.sink.hold = 1;
    env.source.send(step);
    env.source.idle();
    repeat (40) @(posedge ctl.clk);
    env.sink.hold = 0;

    for (int b = 0; b < beats_out; b++) begin
      int waited = 0;
      while (env.sink.beats.try_get(
          beat
      ) == 0) begin
        @(posedge ctl.clk);
        if (++waited > 5000) break;
      end
      if (waited > 5000) begin
        erf_hd_tb_log::error($sformatf("output beat %0d of the short packet missing", b));
        break;
      end
      erf_hd_tb_log::check(beat.user[0] === (b == 0), $sformatf("first-beat flag %b on output beat %0d", beat.user[0], b
                           ));
      erf_hd_tb_log::check(beat.last === (b == beats_out - 1), $sformatf("TLAST %b on output beat %0d", beat.last, b));
      erf_hd_tb_log::check(beat.data === '0, $sformatf("output beat %0d of an all-zero packet is not zero", b));
      record = 128'(beat.user >> header("ERF_HD_TUSER_RECORD_SHIFT"));
    end
    repeat (50) @(posedge ctl.clk);
    erf_hd_tb_log::check(env.sink.beats.num() == 0, "beats after the short packet's output");

    // status record through the header, against the specification's values for a short all-zero packet
    record_field(record, "TAG", tag);
    record_field(record, "OUTCOME", 6);
    record_field(record, "STOP", 0);
    record_field(record, "ITERATIONS", 0);
    record_field(record, "WEIGHT_IN", 0);
    record_field(record, "WEIGHT_OUT", 0);
    record_field(record, "FLIPS_UP", 0);
    record_field(record, "FLIPS_DOWN", 0);
    record_field(record, "BEATS", 1);
    erf_hd_tb_log::check(record[127:112] == 0 && record[63:61] == 0 && record[47:45] == 0 && record[31:26] == 0,
                         $sformatf("status record 0x%032h has bits outside its fields", record));

    // statistics at the header's addresses
    for (int o = 0; o < 7; o++) begin
      apb.read_check(header_address("ERF_HD_STAT_OUTCOME", o), o == 6 ? 32'd1 : 32'd0, '1, $sformatf(
                     "STAT_OUTCOME[%0d] after one length error", o));
    end
    apb.read_check(header_address("ERF_HD_STAT_OUTCOME", header("ERF_HD_OUT_LENGTH")), 32'd1, '1,
                   "STAT_OUTCOME of ERF_HD_OUT_LENGTH");
    apb.read_check(reg_address("STAT_DROPPED"), 32'd1, '1, "STAT_DROPPED after one stray beat");
    apb.read_check(reg_address("STAT_ITERATIONS"), 32'd0, '1, "STAT_ITERATIONS after a frame not decoded");
    apb.read_check(reg_address("STAT_IN_STALL"), 32'(env.sink.in_stall), '1, "STAT_IN_STALL");
    apb.read_check(reg_address("STAT_OUT_HOLD"), 32'(env.sink.out_hold), '1, "STAT_OUT_HOLD");
    erf_hd_tb_log::check(env.sink.out_hold > 0, "the held output counted no hold cycle");
    apb.read_check(reg_address("ERR_CAUSE"), header("ERF_HD_ERR_LENGTH"), '1, "ERR_CAUSE after a short packet");
    @(posedge ctl.clk);
    erf_hd_tb_log::check(ctl.irq === 1'b1, "irq low with ERR_CAUSE.LENGTH set and unmasked");
    apb.write(reg_address("ERR_CAUSE"), header("ERF_HD_ERR_LENGTH"), 1'b0);

    // any write clears every counter
    apb.write(reg_address("CTRL"), 32'h0, 1'b0);
    apb.write(reg_address("STAT_CLEAR"), 32'h0, 1'b0);
    env.sink.clear_counts();
    foreach (registers[r]) begin
      if (registers[r].name.substr(0, 4) != "STAT_") continue;
      apb.read_check(address_of(registers[r]), 32'h0, '1, {registers[r].name, " after STAT_CLEAR"});
    end
    apb.write(reg_address("CODE_VALID"), 32'h0, 1'b0);
  endtask

  function void record_field(bit [127:0] record, string name, bit [31:0] expected);
    int unsigned value;
    if (erf_hd_header_record(name, record[63:0], record[127:64], value) == 0)
      erf_hd_tb_log::error({"the register header has no ERF_HD_REC_", name});
    erf_hd_tb_log::check(value == expected, $sformatf(
                         "record %s reads %0d through the header, the specification gives %0d", name, value, expected));
  endfunction

  // bus: the word after each window and the ends of every hole answer PSLVERR to reads and writes
  task holes();
    bit [15:0] addresses[$];
    bit [31:0] value;
    addresses.push_back(reg_address("STAT_CLEAR") + 16'd4);
    addresses.push_back(header_address("ERF_HD_STAT_OUTCOME", 0) - 16'd4);
    addresses.push_back(header_address("ERF_HD_STAT_OUTCOME", 6) + 16'd4);
    addresses.push_back(reg_address("STAT_DROPPED") + 16'd4);
    addresses.push_back(header_address("ERF_HD_SCHEDULE_WORD", 0) - 16'd4);
    addresses.push_back(header_address("ERF_HD_SCHEDULE_WORD", 31) + 16'd4);
    addresses.push_back(header_address("ERF_HD_COLUMN_WORD", 0) - 16'd4);
    addresses.push_back(header_address("ERF_HD_COLUMN_WORD", 575) + 16'd4);
    addresses.push_back(16'h1FFC);
    foreach (addresses[i]) begin
      apb.read(addresses[i], value, 1'b1);
      expect_cause(header("ERF_HD_ERR_BAD_ACCESS"), $sformatf("a read of 0x%04h", addresses[i]));
      apb.write(addresses[i], 32'hFFFF_FFFF, 1'b1);
      expect_cause(header("ERF_HD_ERR_BAD_ACCESS"), $sformatf("a write to 0x%04h", addresses[i]));
    end
    apb.read_check(reg_address("ERR_CAUSE"), 32'h0, '1, "ERR_CAUSE after the holes");
  endtask

  // bus: a reset returns every register to its reset value and keeps the column table
  task reset_again();
    int wrong = 0;
    bit [31:0] value;
    apb.write(reg_address("ITER_CAP"), 32'd7, 1'b0);
    apb.write(reg_address("ERR_MASK"), 32'h5, 1'b0);
    apb.write(header_address("ERF_HD_SCHEDULE_WORD", 0), 32'd1, 1'b0);
    apb.write(reg_address("CODE_VALID"), 32'h1, 1'b0);
    apb.write(reg_address("CTRL"), 32'h1, 1'b0);
    ctl.rst <= 1'b1;
    repeat (3) @(posedge ctl.clk);
    ctl.rst <= 1'b0;
    env.sink.clear_counts();
    reset_values("after a second reset");
    for (int e = 0; e < 576; e++) begin
      apb.read(header_address("ERF_HD_COLUMN_WORD", e), value);
      if (value != column_written[e]) wrong++;
    end
    erf_hd_tb_log::check(wrong == 0, $sformatf("%0d column entries changed through reset", wrong));
  endtask

  task run();
    specification();
    header_fields();
    reset_values("after reset");
    read_fields();
    access_kinds();
    control();
    windows();
    traffic();
    holes();
    reset_again();
    erf_hd_tb_log::note($sformatf("register map checked at CIRC %0d", circ));
  endtask
endclass

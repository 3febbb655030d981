// Register map: the specification's registers, statistics and table windows at the addresses of the C header

  erf_reg_spec map_registers[$];
  string map_err_names[6] = '{"STALE_TAG", "SHORT", "LONG", "FAIL_STATUS", "BAD_JOB", "DRAM"};
  string map_stat_names[15] = '{
      "PAGE_READS",
      "LEVEL_SENSES",
      "RESP_GOOD",
      "RESP_SHORT",
      "RESP_LONG",
      "RESP_FAIL",
      "RESP_DROPPED",
      "DECODES",
      "DECODE_RESULTS",
      "ITERATIONS",
      "STALLS",
      "EARLY",
      "BUF_WAIT",
      "BUF_WAIT_SUM",
      "ERRORS"
  };

  // header access
  function bit [63:0] header(string macro);
    longint unsigned value;
    if (erf_header_constant(macro, value) == 0) erf_log::error($sformatf("the register header has no %s", macro));
    return value;
  endfunction

  function bit [15:0] header_address(string macro, int unsigned a = 0, int unsigned b = 0, int unsigned c = 0,
                                     int unsigned d = 0);
    int unsigned address;
    if (erf_header_address(macro, a, b, c, d, address) == 0)
      erf_log::error($sformatf("the register header has no %s", macro));
    erf_log::check(address < 32'h1_0000, $sformatf(
                   "%s(%0d, %0d, %0d, %0d) gives 0x%08h, past the 16-bit APB address", macro, a, b, c, d, address));
    return address[15:0];
  endfunction

  function bit [31:0] field_bits(int msb, int lsb);
    bit [31:0] mask = '0;
    for (int b = lsb; b <= msb; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  function bit [15:0] header_offset(string macro);
    bit [63:0] value = header(macro);
    erf_log::check(value < 64'h1_0000, $sformatf("%s is 0x%0h, past the 16-bit APB address", macro, value));
    return value[15:0];
  endfunction

  function bit [15:0] map_address(erf_reg_spec entry);
    if (entry.address_index >= 0) return header_address(entry.address_macro, entry.address_index);
    return header_offset(entry.address_macro);
  endfunction

  function erf_reg_spec add_register(string name, bit [15:0] offset, string access, bit [31:0] reset);
    erf_reg_spec entry = new(name, offset, access, reset);
    map_registers.push_back(entry);
    return entry;
  endfunction

  // registers as the interface specification lists them
  function void map_specification();
    erf_reg_spec entry;
    bit [31:0] config_value;
    config_value = 32'(env.z) | (32'(env.contexts) << 10) | (32'(env.soft_bits) << 16) | (32'(env.stripe_max) << 18);

    entry = add_register("ID", 16'h000, "RO", 32'h4552_4610);
    entry.field("IDENTIFIER", 31, 8, "ERF_ID_IDENTIFIER_MASK", "ERF_ID_IDENTIFIER_SHIFT");
    entry.field("MAJOR", 7, 4, "ERF_ID_MAJOR_MASK", "ERF_ID_MAJOR_SHIFT");
    entry.field("MINOR", 3, 0, "ERF_ID_MINOR_MASK", "ERF_ID_MINOR_SHIFT");
    entry = add_register("CONFIG", 16'h004, "RO", config_value);
    entry.field("CIRC", 9, 0, "ERF_CONFIG_CIRC_MASK", "ERF_CONFIG_CIRC_SHIFT");
    entry.field("CONTEXTS", 15, 10, "ERF_CONFIG_CONTEXTS_MASK", "ERF_CONFIG_CONTEXTS_SHIFT");
    entry.field("SOFT_BITS", 17, 16, "ERF_CONFIG_SOFT_BITS_MASK", "ERF_CONFIG_SOFT_BITS_SHIFT");
    entry.field("STRIPE_MAX", 23, 18, "ERF_CONFIG_STRIPE_MAX_MASK", "ERF_CONFIG_STRIPE_MAX_SHIFT");
    entry = add_register("CTRL", 16'h008, "RW", 32'h0);
    entry.field("ENABLE", 0, 0, "ERF_CTRL_ENABLE");
    entry = add_register("TABLE_VALID", 16'h00C, "RW", 32'h0);
    entry.field("code table", 0, 0, "ERF_TABLE_CODE");
    entry.field("programs", 1, 1, "ERF_TABLE_PROGRAMS");
    entry.field("offset sets", 2, 2, "ERF_TABLE_OFFSET_SETS");
    entry.field("LLR tables", 3, 3, "ERF_TABLE_LLR");
    entry.field("bias table", 4, 4, "ERF_TABLE_BIAS");
    entry.field("retry state", 5, 5, "ERF_TABLE_RETRY");
    entry.field("stripe map", 6, 6, "ERF_TABLE_STRIPE");
    entry.field("defect bitmaps", 7, 7, "ERF_TABLE_DEFECT");
    entry = add_register("STATUS", 16'h010, "RO", 32'h1);
    entry.field("IDLE", 0, 0, "ERF_STATUS_IDLE");
    entry.field("QUARANTINE", 1, 1, "ERF_STATUS_QUARANTINE");
    entry.field("GUARD", 2, 2, "ERF_STATUS_GUARD");
    entry.field("busy contexts", 15, 8, "ERF_STATUS_BUSY_MASK", "ERF_STATUS_BUSY_SHIFT");
    entry = add_register("ERR_CAUSE", 16'h014, "RW1C", 32'h0);
    foreach (map_err_names[i]) entry.field(map_err_names[i], i, i, {"ERF_ERR_", map_err_names[i]});
    entry = add_register("ERR_MASK", 16'h018, "RW", 32'h0);
    foreach (map_err_names[i]) entry.field(map_err_names[i], i, i, {"ERF_ERR_", map_err_names[i]});
    entry = add_register("ABORT", 16'h01C, "WO", 32'h0);
    entry.field("job tag", 15, 0, "ERF_ABORT_TAG_MASK");
    entry = add_register("QUARANTINE", 16'h020, "RW", 32'h1_0000);
    entry.field("quarantine time", 23, 0, "ERF_QUARANTINE_MASK");
    entry = add_register("QUAR_CLEAR", 16'h024, "WO", 32'h0);
    entry.field("free every tag", 0, 0, "ERF_QUAR_CLEAR_ALL");
    entry = add_register("ERASED_LIMIT", 16'h028, "RW", 32'h200);
    entry.field("limit", 15, 0, "ERF_ERASED_LIMIT_MASK");
    entry = add_register("ZERO_LIMIT", 16'h02C, "RW", 32'h200);
    entry.field("limit", 15, 0, "ERF_ZERO_LIMIT_MASK");
    entry = add_register("SYND_LIMIT", 16'h030, "RW", 32'hFFFF);
    entry.field("weight", 15, 0, "ERF_SYND_LIMIT_MASK");
    entry = add_register("DEC_OFFSET", 16'h034, "RW", 32'h1);
    entry.field("b", 1, 0, "ERF_DEC_OFFSET_B");
    entry.field("scale", 4, 4, "ERF_DEC_OFFSET_SCALE");
    entry.field("fine", 5, 5, "ERF_DEC_OFFSET_FINE");
    entry = add_register("FLAT_LIMIT", 16'h038, "RW", 32'h0);
    entry.field("curvature", 15, 0, "ERF_FLAT_LIMIT_MASK");
    entry = add_register("CYCLE", 16'h03C, "RO", 32'h0);
    entry.field("cycles", 31, 0, "");
    for (int c = 0; c < 16; c++) begin
      entry = add_register($sformatf("CAP[%0d]", c), 16'h040 + 16'(4 * c), "RW", 32'h4);
      entry.field("reads", 5, 0, "ERF_CAP_MASK");
      entry.address_macro = "ERF_REG_CAP";
      entry.address_index = c;
    end
  endfunction

  function bit [15:0] stat_address(string name);
    return header_offset({"ERF_STAT_", name});
  endfunction

  // Every statistics word of the specification: STAT_CLEAR, the fifteen counters, eight by outcome and sixteen bins
  function void stat_words(output bit [15:0] addresses[$], output bit [15:0] offsets[$], output string names[$]);
    addresses.delete();
    offsets.delete();
    names.delete();
    foreach (map_stat_names[i]) begin
      addresses.push_back(stat_address(map_stat_names[i]));
      offsets.push_back(16'h104 + 16'(4 * i));
      names.push_back({"STAT_", map_stat_names[i]});
    end
    for (int o = 0; o < 8; o++) begin
      addresses.push_back(header_address("ERF_STAT_JOBS", o));
      offsets.push_back(16'h140 + 16'(4 * o));
      names.push_back($sformatf("STAT_JOBS[%0d]", o));
    end
    for (int b = 0; b < 16; b++) begin
      addresses.push_back(header_address("ERF_STAT_LATENCY", b));
      offsets.push_back(16'h160 + 16'(4 * b));
      names.push_back($sformatf("STAT_LATENCY[%0d]", b));
    end
  endfunction

  // header against specification, without the bus
  task map_header_fields();
    bit [15:0] stat_addresses[$], stat_offsets[$];
    string stat_names[$];
    bit [31:0] union_bits;

    foreach (map_registers[r]) begin
      erf_reg_spec entry = map_registers[r];
      erf_log::check(
          map_address(entry) == entry.offset, $sformatf(
          "header address of %s is 0x%03h, the specification gives 0x%03h", entry.name, map_address(entry), entry.offset
          ));
      foreach (entry.field_names[f]) begin
        bit [31:0] mask;
        if (entry.mask_macros[f] == "") continue;
        mask = header(entry.mask_macros[f]);
        erf_log::check(mask == field_bits(entry.field_msb[f], entry.field_lsb[f]), $sformatf(
                       "%s of %s %s is 0x%08h, the specification gives bits %0d:%0d",
                       entry.mask_macros[f],
                       entry.name,
                       entry.field_names[f],
                       mask,
                       entry.field_msb[f],
                       entry.field_lsb[f]
                       ));
        if (entry.shift_macros[f] != "") map_constant(entry.shift_macros[f], entry.field_lsb[f]);
      end
    end

    // reset values, ID fields and whole-register masks
    map_constant("ERF_ID_VALUE", 32'h4552_4610);
    map_constant("ERF_ID_IDENTIFIER_VALUE", 32'h45_5246);
    map_constant("ERF_ID_MAJOR_VALUE", 1);
    map_constant("ERF_ID_MINOR_VALUE", 0);
    foreach (map_registers[r]) begin
      string macro;
      if (map_registers[r].reset == 0 || map_registers[r].name inside {"ID", "CONFIG"}) continue;
      macro = map_registers[r].address_index >= 0 ? "ERF_RESET_CAP" : {"ERF_RESET_", map_registers[r].name};
      map_constant(macro, map_registers[r].reset);
    end
    union_bits = '0;
    foreach (map_err_names[i]) union_bits |= 32'(header({"ERF_ERR_", map_err_names[i]}));
    erf_log::check(union_bits == 32'h3F, "the ERF_ERR_ bits are not the six causes");
    map_constant("ERF_ERR_ALL", 32'h3F);
    map_constant("ERF_DEC_OFFSET_MASK", 32'h33);
    map_constant("ERF_CHANNELS", 16);

    // statistics
    map_constant("ERF_STAT_CLEAR", 16'h100);
    map_constant("ERF_STAT_CLEAR_ALL", 32'h1);
    map_constant("ERF_STAT_LATENCY_BINS", 16);
    map_constant("ERF_STAT_MAX", 32'hFFFF_FFFF);
    stat_words(stat_addresses, stat_offsets, stat_names);
    foreach (stat_addresses[i])
      erf_log::check(stat_addresses[i] == stat_offsets[i], $sformatf(
                     "header address of %s is 0x%03h, the specification gives 0x%03h",
                     stat_names[i],
                     stat_addresses[i],
                     stat_offsets[i]
                     ));

    // table words and their fields
    map_window_words();
    map_constant("ERF_CODE_CIRCULANTS", 576);
    map_constant("ERF_CODE_LAYER_CIRCS", 36);
    map_field_check("ERF_CODE_COLUMN_MASK", "ERF_CODE_COLUMN_SHIFT", 7, 0);
    map_field_check("ERF_CODE_SHIFT_MASK", "ERF_CODE_SHIFT_SHIFT", 15, 8);
    map_field_check("ERF_CODE_LAST", "", 16, 16);
    map_field_check("ERF_CODE_P2_POS_MASK", "", 5, 0);
    map_field_check("ERF_STRIPE_GROUP_MASK", "", 4, 0);
    map_field_check("ERF_STRIPE_GROUP_VALID", "", 8, 8);
    map_field_check("ERF_STRIPE_MEMBER_CHANNEL_MASK", "", 3, 0);
    map_field_check("ERF_STRIPE_MEMBER_DIE_MASK", "ERF_STRIPE_MEMBER_DIE_SHIFT", 6, 4);
    map_field_check("ERF_STRIPE_MEMBER_VALID", "", 8, 8);
    map_field_check("ERF_STRIPE_MEMBER_PARITY", "", 9, 9);
    map_step_field_check("ERF_STEP_OPCODE_MASK", "ERF_STEP_OPCODE_SHIFT", 3, 0);
    map_step_field_check("ERF_STEP_FAIL_MASK", "ERF_STEP_FAIL_SHIFT", 8, 4);
    map_step_field_check("ERF_STEP_ITER_MASK", "ERF_STEP_ITER_SHIFT", 13, 9);
    map_step_field_check("ERF_STEP_SWEEP_MASK", "ERF_STEP_SWEEP_SHIFT", 51, 44);
    map_constant("ERF_STEP_FAIL_END", 16);
    map_constant("ERF_OP_HARD", 1);
  endtask

  function void map_constant(string macro, bit [63:0] expected);
    erf_log::check(header(macro) == expected, $sformatf(
                   "%s is 0x%0h, the specification gives 0x%0h", macro, header(macro), expected));
  endfunction

  function void map_field_check(string mask_macro, string shift_macro, int msb, int lsb);
    erf_log::check(header(mask_macro) == 64'(field_bits(msb, lsb)), $sformatf(
                   "%s is 0x%0h, the specification gives bits %0d:%0d", mask_macro, header(mask_macro), msb, lsb));
    if (shift_macro != "") map_constant(shift_macro, lsb);
  endfunction

  function void map_step_field_check(string mask_macro, string shift_macro, int msb, int lsb);
    bit [63:0] mask = '0;
    for (int b = lsb; b <= msb; b++) mask[b] = 1'b1;
    erf_log::check(header(mask_macro) == mask, $sformatf(
                   "%s is 0x%0h, the specification gives step bits %0d:%0d", mask_macro, header(mask_macro), msb, lsb));
    map_constant(shift_macro, lsb);
  endfunction

  // Every word-address macro over its whole index range, against the window's index rule
  function void map_window_words();
    int wrong = 0;
    map_constant("ERF_WIN_PROGRAMS", 16'h0400);
    map_constant("ERF_WIN_OFFSET_SETS", 16'h0800);
    map_constant("ERF_WIN_LLR", 16'h0A00);
    map_constant("ERF_WIN_BIAS", 16'h0B00);
    map_constant("ERF_WIN_RETRY", 16'h1000);
    map_constant("ERF_WIN_CODE_P1", 16'h2000);
    map_constant("ERF_WIN_CODE_P2", 16'h3000);
    map_constant("ERF_WIN_STRIPE", 16'h4000);
    map_constant("ERF_WIN_STRIPE_MEMBER", 16'h5000);
    map_constant("ERF_WIN_DEFECT", 16'h8000);
    map_constant("ERF_WIN_DEFECT_STRIDE", 16'h2000);
    for (int p = 0; p < 8; p++)
    for (int s = 0; s < 16; s++)
    for (int h = 0; h < 2; h++) wrong += map_word("ERF_PROGRAM_WORD", 16'h0400, (p * 16 + s) * 2 + h, p, s, h);
    for (int set = 0; set < 32; set++)
    for (int t = 0; t < 4; t++) wrong += map_word("ERF_OFFSET_SET_WORD", 16'h0800, set * 4 + t, set, t);
    for (int llr_table = 0; llr_table < 6; llr_table++)
    for (int cls = 0; cls < 16; cls++)
    wrong += map_word("ERF_LLR_WORD", 16'h0A00, llr_table * 4 + cls / 4, llr_table, cls);
    for (int t = 0; t < 4; t++)
    for (int threshold = 0; threshold < 4; threshold++)
    for (int bin = 0; bin < 16; bin++)
    wrong += map_word("ERF_BIAS_WORD", 16'h0B00, t * 16 + threshold * 4 + bin / 4, t, threshold, bin);
    for (int channel = 0; channel < 16; channel++)
    for (int die = 0; die < 8; die++)
    for (int plane = 0; plane < 2; plane++)
    for (int t = 0; t < 4; t++)
    wrong += map_word("ERF_RETRY_WORD", 16'h1000, {channel[3:0], die[2:0], plane[0], t[1:0]}, channel, die, plane, t);
    for (int circulant = 0; circulant < 576; circulant++)
    wrong += map_word("ERF_CODE_P1_WORD", 16'h2000, circulant, circulant);
    for (int layer = 0; layer < 16; layer++)
    for (int slot = 0; slot < 36; slot++)
    wrong += map_word("ERF_CODE_P2_WORD", 16'h3000, layer * 36 + slot, layer, slot);
    for (int channel = 0; channel < 16; channel++)
    for (int die = 0; die < 8; die++)
    wrong += map_word("ERF_STRIPE_GROUP_WORD", 16'h4000, channel * 8 + die, channel, die);
    for (int group = 0; group < 32; group++)
    for (int member = 0; member < 32; member++)
    wrong += map_word("ERF_STRIPE_MEMBER_WORD", 16'h5000, group * 32 + member, group, member);
    for (int slot = 0; slot < 2; slot++)
    for (int w = 0; w < map_defect_words(); w++)
    wrong += map_word("ERF_DEFECT_WORD", 16'h8000 + 16'(slot * 16'h2000), w, slot, w);
    erf_log::check(wrong == 0, $sformatf("%0d word addresses of the header differ from the window rules", wrong));
  endfunction

  // 1 and a message for the first few when the header's word differs from base + 4 * index
  function int map_word(string macro, bit [15:0] base, int index, int a, int b = 0, int c = 0, int d = 0);
    bit [15:0] expected = base + 16'(4 * index);
    bit [15:0] address = header_address(macro, a, b, c, d);
    if (address == expected) return 0;
    erf_log::error(
        $sformatf("%s(%0d, %0d, %0d, %0d) is 0x%04h, the window rule gives 0x%04h", macro, a, b, c, d, address, expected
        ));
    return 1;
  endfunction

  // a defect slot holds one bit per cell, N = 144 Z cells
  function int map_defect_words();
    return 144 * env.z / 32;
  endfunction

  // bus: reset values
  task map_reset_values(longint released);
    bit [31:0] value;
    foreach (map_registers[r]) begin
      erf_reg_spec entry = map_registers[r];
      env.apb.read(map_address(entry), value);
      if (entry.name == "CYCLE") begin
        longint elapsed = env.ctl.cycle - released;
        erf_log::check(value <= elapsed && value + 16 >= elapsed, $sformatf(
                       "CYCLE reads %0d with %0d cycles since the reset was released", value, elapsed));
      end else begin
        erf_log::check(value == entry.reset, $sformatf(
                       "%s reads 0x%08h after reset, the specification gives 0x%08h", entry.name, value, entry.reset));
      end
      erf_log::check((value & ~entry.bits()) == 0, $sformatf(
                     "%s reads 0x%08h, with bits set outside its fields", entry.name, value));
    end
  endtask

  // a field of a register value through the header's mask and shift
  function bit [31:0] header_field(bit [31:0] value, string field);
    return 32'((value & header({field, "_MASK"})) >> header({field, "_SHIFT"}));
  endfunction

  // bus: the fields of ID, CONFIG and STATUS through the header's masks and shifts
  task map_read_fields();
    bit [31:0] value;
    env.apb.read(header_offset("ERF_REG_ID"), value);
    erf_log::check(header_field(value, "ERF_ID_IDENTIFIER") == 32'h45_5246, "ID identifier field is not \"ERF\"");
    erf_log::check(header_field(value, "ERF_ID_MAJOR") == 1, "ID major version is not 1");
    erf_log::check(header_field(value, "ERF_ID_MINOR") == 0, "ID minor version is not 0");
    env.apb.read(header_offset("ERF_REG_CONFIG"), value);
    erf_log::check(header_field(value, "ERF_CONFIG_CIRC") == env.z, "CONFIG.CIRC differs from the build");
    erf_log::check(header_field(value, "ERF_CONFIG_CONTEXTS") == env.contexts,
                   "CONFIG.CONTEXTS differs from the build");
    erf_log::check(header_field(value, "ERF_CONFIG_SOFT_BITS") == env.soft_bits,
                   "CONFIG.SOFT_BITS differs from the build");
    erf_log::check(header_field(value, "ERF_CONFIG_STRIPE_MAX") == env.stripe_max,
                   "CONFIG.STRIPE_MAX differs from the build");
    env.apb.read(header_offset("ERF_REG_STATUS"), value);
    erf_log::check((value & header("ERF_STATUS_IDLE")) != 0, "STATUS.IDLE clear with nothing running");
    erf_log::check(header_field(value, "ERF_STATUS_BUSY") == 0, "STATUS counts busy contexts with no job");
    erf_log::check((value & (header("ERF_STATUS_QUARANTINE") | header("ERF_STATUS_GUARD"))) == 0,
                   "STATUS.QUARANTINE or GUARD set after the power-on reset");
  endtask

  // bus: read-only, read-write and write-only registers
  task map_access_kinds();
    bit [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0, 32'h5A5A_5A5A, 32'hA5A5_A5A5};
    bit [31:0] value, previous;
    foreach (map_registers[r]) begin
      erf_reg_spec entry = map_registers[r];
      bit [15:0] address = map_address(entry);
      case (entry.access)
        "RO": begin
          env.apb.read(address, previous);
          env.apb.write(address, ~previous, 1'b1);
          if (entry.name != "CYCLE") env.apb.read_check(address, previous, '1, {entry.name, " after a refused write"});
        end
        "RW": begin
          foreach (patterns[p]) begin
            env.apb.write(address, patterns[p]);
            env.apb.read_check(address, patterns[p] & entry.bits(), '1, {entry.name, " written"});
          end
          env.apb.write(address, entry.reset);
          env.apb.write_strobe(address, ~entry.reset, 4'h7, 1'b1);
          env.apb.write_strobe(address, ~entry.reset, 4'h0, 1'b1);
          env.apb.read_check(address, entry.reset, '1, {entry.name, " after refused partial writes"});
        end
        "WO": begin
          env.apb.write(address, entry.bits());
          env.apb.read_check(address, 32'h0, '1, {entry.name, " reads as zero"});
        end
        "RW1C": begin
          env.apb.write(address, 32'hFFFF_FFFF);
          env.apb.read_check(address, 32'h0, '1, {entry.name, " after clearing nothing"});
        end
        default: erf_log::error({"unknown access kind ", entry.access});
      endcase
    end

    // distinct values in every read-write register at once, so that no two decode to one
    foreach (map_registers[r]) begin
      if (map_registers[r].access == "RW") env.apb.write(map_address(map_registers[r]), distinct_value(r));
    end
    foreach (map_registers[r]) begin
      erf_reg_spec entry = map_registers[r];
      if (entry.access != "RW") continue;
      env.apb.read_check(map_address(entry), distinct_value(r) & entry.bits(), '1, {entry.name, " among the others"});
    end
    foreach (map_registers[r]) begin
      if (map_registers[r].access == "RW") env.apb.write(map_address(map_registers[r]), map_registers[r].reset);
    end

    // address bits 1:0 are ignored
    env.apb.write(header_offset("ERF_REG_FLAT_LIMIT") + 16'd3, 32'h1234);
    env.apb.read_check(header_offset("ERF_REG_FLAT_LIMIT") + 16'd1, 32'h1234, '1, "FLAT_LIMIT at a byte address");
    env.apb.write(header_offset("ERF_REG_FLAT_LIMIT"), 32'h0);
  endtask

  function bit [31:0] distinct_value(int index);
    return 32'(index) * 32'h0101_0101 + 32'h0102_0304;
  endfunction

  // bus: ERR_CAUSE clears by writing ones, and the statistics window
  task map_error_and_statistics();
    bit [15:0] stat_addresses[$], stat_offsets[$];
    string stat_names[$];
    bit [15:0] cause = header_offset("ERF_REG_ERR_CAUSE");
    bit [31:0] stale = header("ERF_ERR_STALE_TAG");
    bit [31:0] value;

    stat_words(stat_addresses, stat_offsets, stat_names);
    foreach (stat_addresses[i]) env.apb.read_check(stat_addresses[i], 32'h0, '1, {stat_names[i], " after reset"});
    env.apb.read_check(header_offset("ERF_STAT_CLEAR"), 32'h0, '1, "STAT_CLEAR reads as zero");
    foreach (stat_addresses[i]) env.apb.write(stat_addresses[i], 32'h1, 1'b1);
    env.apb.read(16'h01A0, value, 1'b1);
    env.apb.read(16'h01FC, value, 1'b1);
    env.apb.write(16'h01A0, 32'h0, 1'b1);
    env.apb.write(16'h01FC, 32'h0, 1'b1);

    // a stray response sets STALE_TAG and counts once as dropped and once as an error
    env.seq.inject_stray(6'd9, env.seq.page_beats);
    env.cycles(env.seq.page_beats + 40);
    env.apb.read_check(cause, stale, '1, "ERR_CAUSE after a stray response");
    env.apb.write(cause, 32'h0);
    env.apb.write(cause, header("ERF_ERR_ALL") & ~stale);
    env.apb.read_check(cause, stale, '1, "ERR_CAUSE after writing zero to STALE_TAG");
    env.apb.write(cause, stale);
    env.apb.read_check(cause, 32'h0, '1, "ERR_CAUSE after writing one to STALE_TAG");
    env.apb.read_check(stat_address("RESP_DROPPED"), 32'h1, '1, "STAT_RESP_DROPPED after a stray response");
    env.apb.read_check(stat_address("ERRORS"), 32'h1, '1, "STAT_ERRORS after a stray response");

    // STAT_CLEAR acts on bit 0 only
    env.apb.write(header_offset("ERF_STAT_CLEAR"), ~32'(header("ERF_STAT_CLEAR_ALL")));
    env.apb.read_check(stat_address("RESP_DROPPED"), 32'h1, '1, "STAT_RESP_DROPPED after STAT_CLEAR without bit 0");
    env.apb.write(header_offset("ERF_STAT_CLEAR"), header("ERF_STAT_CLEAR_ALL"));
    foreach (stat_addresses[i]) env.apb.read_check(stat_addresses[i], 32'h0, '1, {stat_names[i], " after STAT_CLEAR"});
  endtask

  // bus: the first and last word of every table window, the word after it, and the holes between windows
  task map_windows();
    bit [31:0] value;
    bit [15:0] address;
    bit [15:0] table_valid = header_offset("ERF_REG_TABLE_VALID");
    bit [63:0] hard_retry, step;
    bit [31:0] member, code_word;
    int last_member;

    // words that read back as written
    map_word_round_trip(header_address("ERF_OFFSET_SET_WORD", 0, 0), 32'h7F80_01FF, 32'h7F80_01FF, "offset set 0");
    map_word_round_trip(header_address("ERF_OFFSET_SET_WORD", 31, 3), 32'h0180_7FFE, 32'h0180_7FFE, "offset set 31");
    map_word_round_trip(header_address("ERF_BIAS_WORD", 0, 0, 0), 32'h80FF_017F, 32'h80FF_017F, "bias word 0");
    map_word_round_trip(header_address("ERF_BIAS_WORD", 3, 3, 15), 32'h0102_FEFD, 32'h0102_FEFD, "last bias word");
    map_word_round_trip(header_address("ERF_RETRY_WORD", 0, 0, 0, 0), 32'h1122_33C4, 32'h1122_33C4, "retry word 0");
    map_word_round_trip(header_address("ERF_RETRY_WORD", 15, 7, 1, 3), 32'hF0E0_D0C0, 32'hF0E0_D0C0, "last retry word");
    map_word_round_trip(header_address("ERF_STRIPE_GROUP_WORD", 0, 0), 32'h0000_011F, 32'h0000_011F, "group word 0");
    map_word_round_trip(header_address("ERF_STRIPE_GROUP_WORD", 15, 7), 32'h0000_0105, 32'h0000_0105,
                        "last group word");
    member = 32'(header("ERF_STRIPE_MEMBER_VALID") | header("ERF_STRIPE_MEMBER_PARITY"));
    member |= (32'd3 << header("ERF_STRIPE_MEMBER_DIE_SHIFT")) | 32'd9;
    map_word_round_trip(header_address("ERF_STRIPE_MEMBER_WORD", 0, 0), member, 32'h0000_0339, "member word 0");
    map_word_round_trip(header_address("ERF_STRIPE_MEMBER_WORD", 31, env.stripe_max), 32'h0000_017F, 32'h0000_017F,
                        "last member word");
    for (int slot = 0; slot < 2; slot++) begin
      map_word_round_trip(header_address("ERF_DEFECT_WORD", slot, 0), 32'h8000_0001 << slot, 32'h8000_0001 << slot,
                          $sformatf("defect slot %0d word 0", slot));
      map_word_round_trip(header_address("ERF_DEFECT_WORD", slot, map_defect_words() - 1), 32'hDEAD_BEEF, 32'hDEAD_BEEF,
                          $sformatf("defect slot %0d last word", slot));
    end

    // LLR entries read back sign-extended to 8 bits
    map_word_round_trip(header_address("ERF_LLR_WORD", 0, 0), 32'h1F0F_1011, 32'hFF0F_F0F1, "LLR word 0");
    map_word_round_trip(header_address("ERF_LLR_WORD", 5, 15), 32'h0110_0F1E, 32'h01F0_0FFE, "last LLR word");

    // step halves are checked on their own fields
    hard_retry = (64'(header("ERF_OP_HARD")) << header("ERF_STEP_OPCODE_SHIFT")) |
        (64'(header("ERF_STEP_FAIL_END")) << header("ERF_STEP_FAIL_SHIFT")) | (64'd5 << header("ERF_STEP_ITER_SHIFT"));
    address = header_address("ERF_PROGRAM_WORD", 0, 0, 0);
    map_word_round_trip(address, hard_retry[31:0], 32'h0000_0B01, "program 0 step 0 low half");
    env.apb.write(address, 32'(64'd7 << header("ERF_STEP_OPCODE_SHIFT")), 1'b1);
    step = hard_retry & ~64'(header("ERF_STEP_FAIL_MASK"));
    env.apb.write(address, 32'(step | (64'd17 << header("ERF_STEP_FAIL_SHIFT"))), 1'b1);
    env.apb.write(address, 32'(hard_retry & ~64'(header("ERF_STEP_ITER_MASK"))), 1'b1);
    env.apb.write(address, 32'(hard_retry | 64'(header("ERF_STEP_ITER_MASK"))), 1'b1);
    env.apb.read_check(address, 32'h0000_0B01, '1, "step half after refused writes");
    address = header_address("ERF_PROGRAM_WORD", 7, 15, 1);
    map_word_round_trip(address, 32'(header("ERF_STEP_SWEEP_MASK") >> 32), 32'h000F_F000, "last step high half");
    env.apb.write(address, 32'(header("ERF_STEP_SWEEP_MASK") >> 32) | 32'h0010_0000, 1'b1);
    env.apb.read_check(address, 32'h000F_F000, '1, "step high half after a reserved bit");
    env.apb.write(address, 32'h0);

    // code table: refused while enabled, checked on its fields, and any write clears its valid bit
    env.apb.write(table_valid, 32'hFF);
    env.apb.write(header_offset("ERF_REG_CTRL"), header("ERF_CTRL_ENABLE"));
    env.apb.write(header_address("ERF_CODE_P1_WORD", 0), 32'h0000_0503, 1'b1);
    env.apb.write(header_offset("ERF_REG_CTRL"), 32'h0);
    env.apb.read_check(table_valid, 32'hFF, '1, "TABLE_VALID after a code write refused while enabled");
    code_word = (32'd5 << header("ERF_CODE_SHIFT_SHIFT")) | (32'd3 << header("ERF_CODE_COLUMN_SHIFT"));
    map_word_round_trip(header_address("ERF_CODE_P1_WORD", 0), code_word, 32'h0000_0503, "code circulant 0");
    env.apb.read_check(table_valid, 32'hFE, '1, "TABLE_VALID after a code write");
    address = header_address("ERF_CODE_P1_WORD", 575);
    map_word_round_trip(address, header("ERF_CODE_LAST") | 32'd143, 32'h0001_008F, "code circulant 575");
    env.apb.write(address, 32'd143, 1'b1);
    env.apb.write(header_address("ERF_CODE_P1_WORD", 1), header("ERF_CODE_LAST") | 32'd1, 1'b1);
    env.apb.write(header_address("ERF_CODE_P1_WORD", 1), 32'd144 << header("ERF_CODE_COLUMN_SHIFT"), 1'b1);
    env.apb.write(header_address("ERF_CODE_P1_WORD", 1), 32'(env.z) << header("ERF_CODE_SHIFT_SHIFT"), 1'b1);
    env.apb.read_check(address, 32'h0001_008F, '1, "code circulant 575 after a refused write");
    map_word_round_trip(header_address("ERF_CODE_P2_WORD", 0, 0), 32'd35, 32'd35, "pass-2 word 0");
    map_word_round_trip(header_address("ERF_CODE_P2_WORD", 15, 35), 32'd0, 32'd0, "last pass-2 word");
    env.apb.write(header_address("ERF_CODE_P2_WORD", 15, 35), 32'd36, 1'b1);
    env.apb.write(table_valid, 32'h0);

    // a stripe member above STRIPE_MAX is refused
    last_member = env.stripe_max;
    if (last_member < 31) begin
      address = header_address("ERF_STRIPE_MEMBER_WORD", 0, last_member + 1);
      env.apb.write(address, 32'h0000_0101, 1'b1);
    end

    // a table word refuses partial strobes
    address = header_address("ERF_RETRY_WORD", 0, 0, 0, 0);
    env.apb.write_strobe(address, 32'h0, 4'hE, 1'b1);
    env.apb.read_check(address, 32'h1122_33C4, '1, "retry word after a refused partial write");

    // the word after each window, where nothing follows it
    map_unmapped(header_address("ERF_LLR_WORD", 5, 15) + 16'd4, "after the static LLR tables");
    map_unmapped(header_address("ERF_BIAS_WORD", 3, 3, 15) + 16'd4, "after the bias table");
    map_unmapped(header_address("ERF_CODE_P1_WORD", 575) + 16'd4, "after code pass 1");
    map_unmapped(header_address("ERF_CODE_P2_WORD", 15, 35) + 16'd4, "after code pass 2");
    map_unmapped(header_address("ERF_STRIPE_GROUP_WORD", 15, 7) + 16'd4, "after the stripe group table");
    map_unmapped(header_address("ERF_STRIPE_MEMBER_WORD", 31, 31) + 16'd4, "after the stripe member table");
    for (int slot = 0; slot < 2; slot++)
      map_unmapped(header_address("ERF_DEFECT_WORD", slot, map_defect_words() - 1) + 16'd4, $sformatf(
                   "after defect slot %0d", slot));

    // holes of the address map
    map_unmapped(header_address("ERF_REG_CAP", 15) + 16'd4, "after CAP[15]");
    map_unmapped(16'h00FC, "below the statistics");
    map_unmapped(16'h0200, "above the statistics");
    map_unmapped(16'h03FC, "below the programs");
    map_unmapped(16'h0AFC, "below the bias table");
    map_unmapped(16'h0FFC, "below the retry state");
    map_unmapped(16'h2FFC, "below code pass 2");
    map_unmapped(16'h3FFC, "below the stripe group table");
    map_unmapped(16'h4FFC, "below the stripe member table");
    map_unmapped(16'h7FFC, "below defect slot 0");
    map_unmapped(16'h9FFC, "below defect slot 1");
    map_unmapped(16'hBFFC, "after defect slot 1");
    map_unmapped(16'hFFFC, "at the top");
  endtask

  task map_word_round_trip(bit [15:0] address, bit [31:0] data, bit [31:0] expected, string what);
    env.apb.write(address, data);
    env.apb.read_check(address, expected, '1, what);
  endtask

  task map_unmapped(bit [15:0] address, string what);
    bit [31:0] value;
    env.apb.read(address, value, 1'b1);
    env.apb.write(address, 32'h0, 1'b1);
  endtask

  // Every register, statistics word and table window of the specification, at the header's addresses
  task register_map();
    longint released;
    env.reset(1'b1, 10);
    released = env.ctl.cycle;
    map_specification();
    map_reset_values(released);
    map_header_fields();
    map_read_fields();
    map_access_kinds();
    map_error_and_statistics();
    map_windows();
  endtask

// The register header seen through DPI-C (erf_regs_header.c)

import "DPI-C" function int erf_header_constant(
  input string name,
  output longint unsigned value
);
import "DPI-C" function int erf_header_address(
  input string name,
  input int unsigned a,
  input int unsigned b,
  input int unsigned c,
  input int unsigned d,
  output int unsigned address
);

// One register as the interface specification gives it, with the header macros of its fields
class erf_reg_spec;
  string name;
  bit [15:0] offset;
  string access;
  bit [31:0] reset;
  string address_macro;
  int address_index;
  string field_names[$];
  int field_msb[$];
  int field_lsb[$];
  string mask_macros[$];
  string shift_macros[$];

  function new(string name, bit [15:0] offset, string access, bit [31:0] reset);
    this.name = name;
    this.offset = offset;
    this.access = access;
    this.reset = reset;
    address_macro = {"ERF_REG_", name};
    address_index = -1;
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

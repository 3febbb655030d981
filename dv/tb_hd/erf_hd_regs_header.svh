// The hard decoder's register header seen through DPI-C (erf_hd_regs_header.c)

import "DPI-C" function int erf_hd_header_constant(
  input string name,
  output longint unsigned value
);
import "DPI-C" function int erf_hd_header_macro(
  input string name,
  input int unsigned a,
  input int unsigned b,
  output int unsigned value
);
import "DPI-C" function int erf_hd_header_record(
  input string name,
  input longint unsigned lo,
  input longint unsigned hi,
  output int unsigned value
);

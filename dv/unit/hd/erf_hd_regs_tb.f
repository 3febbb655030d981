+incdir+rtl/hd
rtl/hd/erf_hd_regs.v
rtl/hd/erf_hd_coltab.v
dv/sva/erf_hd_regs_checker.sv
dv/unit/hd/erf_hd_regs_tb.sv

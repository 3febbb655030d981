+incdir+rtl/hd
rtl/soft/erf_soft_popcount.v
rtl/hd/erf_hd_coltab.v
rtl/hd/erf_hd_in.v
dv/sva/erf_hd_in_checker.sv
dv/unit/hd/erf_hd_in_tb.sv

-f rtl/hd/erf_hd_core.f
dv/sva/erf_hd_core_checker.sv
dv/sva/erf_hd_commit_checker.sv
dv/unit/hd/erf_hd_core_tb.sv

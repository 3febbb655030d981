// Hard decoder block testbench: RTL, checkers and testbench. Paths are relative to the repository root.
-f rtl/hd/erf_hd.f
-f dv/sva/erf_hd.f
-f dv/tb_hd/erf_hd_bench.f

// Hard decoder block testbench: RTL, checkers and testbench. Paths are relative to the repository root.
-f rtl/hd/erf_hd.f
-f dv/sva/erf_hd.f
dv/sva/erf_hd_top_checker.sv
+incdir+dv/tb_hd
dv/tb_hd/erf_hd_tb_ifs.sv
dv/tb_hd/erf_hd_tb_pkg.sv
dv/tb_hd/erf_hd_tb_top.sv

// Hard decoder block testbench and port checker without the RTL, for the RTL and for the netlist
dv/sva/erf_hd_top_checker.sv
+incdir+dv/tb_hd
dv/tb_hd/erf_hd_tb_ifs.sv
dv/tb_hd/erf_hd_tb_pkg.sv
dv/tb_hd/erf_hd_tb_top.sv

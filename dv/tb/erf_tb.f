+incdir+dv/tb
+incdir+dv/tests
dv/tb/erf_tb_ifs.sv
dv/tb/erf_tb_pkg.sv
dv/sva/erf_port_checker.sv
dv/sva/erf_port_bind.sv
dv/tb/erf_tb_top.sv

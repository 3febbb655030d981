// checkers of the hard decoder, bound to every instance
+incdir+rtl/hd
dv/sva/erf_warmup.sv
dv/sva/erf_fifo_checker.sv
dv/sva/erf_ram_1r1w_checker.sv
dv/sva/erf_hd_regs_checker.sv
dv/sva/erf_hd_in_checker.sv
dv/sva/erf_hd_frames_checker.sv
dv/sva/erf_hd_core_checker.sv
dv/sva/erf_hd_out_checker.sv
dv/sva/erf_hd_commit_checker.sv
dv/sva/erf_hd_order_checker.sv
dv/sva/erf_hd_freeze_checker.sv

// checkers of the common blocks, bound to every instance
dv/sva/erf_fifo_checker.sv
dv/sva/erf_rr_arb_checker.sv
dv/sva/erf_warmup.sv
dv/sva/erf_ram_sp_checker.sv
dv/sva/erf_ram_1r1w_checker.sv

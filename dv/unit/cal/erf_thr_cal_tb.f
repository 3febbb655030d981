-f rtl/common/erf_common.f
-f rtl/cal/erf_cal.f
dv/sva/erf_warmup.sv
dv/sva/erf_ram_sp_checker.sv
dv/sva/erf_fifo_checker.sv
-f dv/sva/erf_cal.f
dv/unit/cal/erf_thr_cal_tb.sv

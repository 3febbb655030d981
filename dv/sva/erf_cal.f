// checkers of the threshold calibration unit
dv/sva/erf_cal_sweep_checker.sv
dv/sva/erf_cal_fit_checker.sv
dv/sva/erf_cal_llr_checker.sv

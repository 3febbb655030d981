// threshold calibration
rtl/cal/erf_cal_bias.v
rtl/cal/erf_cal_sweep.v
rtl/cal/erf_cal_fit.v
rtl/cal/erf_cal_llr.v
rtl/cal/erf_thr_cal.v

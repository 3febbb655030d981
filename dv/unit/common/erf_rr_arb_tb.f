+incdir+rtl/common
rtl/common/erf_rr_arb.v
dv/sva/erf_rr_arb_checker.sv
dv/unit/common/erf_rr_arb_tb_lane.sv
dv/unit/common/erf_rr_arb_tb.sv

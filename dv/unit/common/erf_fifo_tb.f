+incdir+rtl/common
rtl/common/erf_fifo.v
dv/sva/erf_fifo_checker.sv
dv/unit/common/erf_fifo_tb_lane.sv
dv/unit/common/erf_fifo_tb.sv

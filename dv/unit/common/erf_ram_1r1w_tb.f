+incdir+rtl/common
rtl/common/erf_ram_1r1w.v
rtl/common/erf_ram_1r1w_tile.v
dv/sva/erf_warmup.sv
dv/sva/erf_ram_1r1w_checker.sv
dv/unit/common/erf_ram_1r1w_tb_lane.sv
dv/unit/common/erf_ram_1r1w_tb.sv

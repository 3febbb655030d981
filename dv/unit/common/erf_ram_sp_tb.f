+incdir+rtl/common
rtl/common/erf_ram_sp.v
rtl/common/erf_ram_sp_tile.v
dv/sva/erf_warmup.sv
dv/sva/erf_ram_sp_checker.sv
dv/unit/common/erf_ram_sp_tb_lane.sv
dv/unit/common/erf_ram_sp_tb.sv

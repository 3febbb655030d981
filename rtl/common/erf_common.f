// common blocks
+incdir+rtl/common
rtl/common/erf_fifo.v
rtl/common/erf_rr_arb.v
rtl/common/erf_ctx_sel.v
rtl/common/erf_ram_sp.v
rtl/common/erf_ram_sp_tile.v
rtl/common/erf_ram_1r1w.v
rtl/common/erf_ram_1r1w_tile.v

// frame buffers and output with their checkers
+incdir+rtl/hd
+incdir+rtl/common
rtl/common/erf_fifo.v
rtl/common/erf_ram_1r1w.v
rtl/common/erf_ram_1r1w_tile.v
rtl/bus/erf_crc32c.v
rtl/soft/erf_soft_popcount.v
rtl/hd/erf_hd_core_count.v
rtl/hd/erf_hd_frames_store.v
rtl/hd/erf_hd_frames.v
rtl/hd/erf_hd_out_flips.v
rtl/hd/erf_hd_out.v
-f dv/sva/common.f
dv/sva/erf_hd_frames_checker.sv
dv/sva/erf_hd_out_checker.sv
dv/unit/hd/erf_hd_frames_tb.sv

// Hard decoder RTL, top erf_hd_top. Paths are relative to the repository root.

// shared blocks
+incdir+rtl/common
rtl/common/erf_fifo.v
rtl/common/erf_ram_1r1w.v
rtl/common/erf_ram_1r1w_tile.v
rtl/soft/erf_soft_popcount.v
rtl/bus/erf_crc32c.v

// bit-flip core
-f rtl/hd/erf_hd_core.f

// registers, column table, input, frame buffers, output
+incdir+rtl/hd
rtl/hd/erf_hd_regs.v
rtl/hd/erf_hd_coltab.v
rtl/hd/erf_hd_in.v
rtl/hd/erf_hd_frames_store.v
rtl/hd/erf_hd_frames.v
rtl/hd/erf_hd_out_flips.v
rtl/hd/erf_hd_out.v

// top
rtl/hd/erf_hd_top.v

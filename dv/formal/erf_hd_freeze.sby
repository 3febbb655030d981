[tasks]
circ64
reach

[options]
circ64: mode prove
reach: mode cover
reach: depth 48

[engines]
circ64: abc pdr
reach: smtbmc yices

[script]
# The whole block at CIRC 64, cut as for the order proof, with the output unit cut too, so the drain handshake and
# release are free. The core's syndrome register is cut, so the control may see a zero stop after any step, and the
# core's zero-commit proof covers the register itself. No assumption constrains a cut output, and the ports are free
# after reset. The reach task covers the release of a settled buffer.
read_slang -G CIRC=64 --blackboxed-module erf_hd_regs --blackboxed-module erf_hd_coltab --blackboxed-module erf_soft_popcount --blackboxed-module erf_hd_frames_store --blackboxed-module erf_hd_core_select --blackboxed-module erf_hd_core_flip --blackboxed-module erf_hd_core_merge --blackboxed-module erf_hd_core_synd --blackboxed-module erf_hd_core_count --blackboxed-module erf_hd_out --top erf_hd_freeze_formal erf_fifo.v erf_ram_1r1w.v erf_ram_1r1w_tile.v erf_soft_popcount.v erf_crc32c.v erf_hd_core_select.v erf_hd_core_flip.v erf_hd_core_merge.v erf_hd_core_synd.v erf_hd_core_count.v erf_hd_core_ctrl.v erf_hd_core.v erf_hd_regs.v erf_hd_coltab.v erf_hd_in.v erf_hd_frames_store.v erf_hd_frames.v erf_hd_out_flips.v erf_hd_out.v erf_hd_top.v erf_hd_freeze_formal.sv
prep -flatten -top erf_hd_freeze_formal
cutpoint -blackbox -noscopeinfo
memory_map
cutpoint -noscopeinfo w:u_dut.u_in.erased w:u_dut.u_in.all_zero w:u_dut.u_frames.weight
opt -fast

[files]
rtl/common/erf_defs.vh
rtl/hd/erf_hd_defs.vh
rtl/common/erf_asap7_tiling.vh
rtl/common/erf_asap7_rf_shapes.vh
rtl/common/erf_fifo.v
rtl/common/erf_ram_1r1w.v
rtl/common/erf_ram_1r1w_tile.v
rtl/soft/erf_soft_popcount.v
rtl/bus/erf_crc32c.v
rtl/hd/erf_hd_core_select.v
rtl/hd/erf_hd_core_flip.v
rtl/hd/erf_hd_core_merge.v
rtl/hd/erf_hd_core_synd.v
rtl/hd/erf_hd_core_count.v
rtl/hd/erf_hd_core_ctrl.v
rtl/hd/erf_hd_core.v
rtl/hd/erf_hd_regs.v
rtl/hd/erf_hd_coltab.v
rtl/hd/erf_hd_in.v
rtl/hd/erf_hd_frames_store.v
rtl/hd/erf_hd_frames.v
rtl/hd/erf_hd_out_flips.v
rtl/hd/erf_hd_out.v
rtl/hd/erf_hd_top.v
dv/formal/erf_hd_top_formal.svh
dv/formal/erf_hd_freeze_formal.sv

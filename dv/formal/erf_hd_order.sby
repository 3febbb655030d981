[tasks]
circ64
reach

[options]
circ64: mode prove
circ64: depth 10
reach: mode cover
reach: depth 48

[engines]
smtbmc yices

[script]
# The whole block at CIRC 64, with every unit that the tags do not pass through cut free. The registers, the column
# table, the frame buffer arrays, the popcounts, the core's select, flip, merge, syndrome and count stages and the
# output's difference counts are black boxes whose outputs take any value in any cycle, and so are the arrival classes,
# the arrival weight and the CRC verdict. No assumption constrains a cut output, and the ports are free after reset.
# The induction passes at depth 10 and proves the properties for every depth. The reach task covers the input's three
# places held at once, the wait, decode and output units each holding a packet behind a closing one, and a packet
# leaving.
read_slang -G CIRC=64 --blackboxed-module erf_hd_regs --blackboxed-module erf_hd_coltab --blackboxed-module erf_soft_popcount --blackboxed-module erf_hd_frames_store --blackboxed-module erf_hd_core_select --blackboxed-module erf_hd_core_flip --blackboxed-module erf_hd_core_merge --blackboxed-module erf_hd_core_synd --blackboxed-module erf_hd_core_count --blackboxed-module erf_hd_out_flips --top erf_hd_order_formal erf_fifo.v erf_ram_1r1w.v erf_ram_1r1w_tile.v erf_soft_popcount.v erf_crc32c.v erf_hd_core_select.v erf_hd_core_flip.v erf_hd_core_merge.v erf_hd_core_synd.v erf_hd_core_count.v erf_hd_core_ctrl.v erf_hd_core.v erf_hd_regs.v erf_hd_coltab.v erf_hd_in.v erf_hd_frames_store.v erf_hd_frames.v erf_hd_out_flips.v erf_hd_out.v erf_hd_top.v erf_hd_order_formal.sv
prep -flatten -top erf_hd_order_formal
cutpoint -blackbox -noscopeinfo
cutpoint -noscopeinfo w:u_dut.u_in.erased w:u_dut.u_in.all_zero w:u_dut.u_frames.weight w:u_dut.u_out.crc_match
memory_map
# Split the flops into bits, so the beat data in the output FIFO and delay line, which nothing reads, is removed.
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff
opt_clean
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
dv/formal/erf_hd_order_formal.sv

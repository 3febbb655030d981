[tasks]
circ64

[options]
mode prove

[engines]
abc pdr

[script]
# The arrays carry no role state, so the store is a black box, and the syndrome weight is left free.
read_slang -G CIRC=64 --blackboxed-module erf_hd_frames_store --top erf_hd_frames_formal erf_ram_1r1w_tile.v erf_ram_1r1w.v erf_hd_core_count.v erf_hd_frames_store.v erf_hd_frames.v erf_hd_frames_formal.sv
prep -flatten -top erf_hd_frames_formal
cutpoint -noscopeinfo w:u_dut.weight
opt -fast

[files]
rtl/common/erf_defs.vh
rtl/hd/erf_hd_defs.vh
rtl/common/erf_asap7_tiling.vh
rtl/common/erf_asap7_rf_shapes.vh
rtl/common/erf_ram_1r1w_tile.v
rtl/common/erf_ram_1r1w.v
rtl/hd/erf_hd_core_count.v
rtl/hd/erf_hd_frames_store.v
rtl/hd/erf_hd_frames.v
dv/formal/erf_hd_frames_formal.sv

[tasks]
circ64
reach

[options]
circ64: mode prove
reach: mode cover
reach: depth 16

[engines]
circ64: abc pdr
reach: smtbmc yices

[script]
# The core at CIRC 64 with its datapath free. The select, flip and merge stages and the weight count are black boxes,
# so the flips, the merged rows, the new decisions, the no-progress flag and the final count take any value in any
# cycle. The control and the syndrome register with its zero test stay. The start, cap, schedule, table entries and
# read data are free inputs, and no assumption constrains them or a cut output. The decisions are written only by the
# commit (core_wr_en), into the buffer of the decode role, which the frame buffer proof keeps apart from the fill port.
# The reach task covers a zero stop followed by its done and by the next load.
read_slang -G CIRC=64 --blackboxed-module erf_hd_core_select --blackboxed-module erf_hd_core_flip --blackboxed-module erf_hd_core_merge --blackboxed-module erf_hd_core_count --top erf_hd_commit_formal erf_hd_core_select.v erf_hd_core_flip.v erf_hd_core_merge.v erf_hd_core_synd.v erf_hd_core_count.v erf_hd_core_ctrl.v erf_hd_core.v erf_hd_commit_formal.sv
prep -flatten -top erf_hd_commit_formal
cutpoint -blackbox -noscopeinfo
memory_map
opt -fast

[files]
rtl/hd/erf_hd_defs.vh
rtl/hd/erf_hd_core_select.v
rtl/hd/erf_hd_core_flip.v
rtl/hd/erf_hd_core_merge.v
rtl/hd/erf_hd_core_synd.v
rtl/hd/erf_hd_core_count.v
rtl/hd/erf_hd_core_ctrl.v
rtl/hd/erf_hd_core.v
dv/formal/erf_hd_commit_formal.sv

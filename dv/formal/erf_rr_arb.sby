[tasks]
n4
n10

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -G N=4 --top erf_rr_arb_formal erf_rr_arb.v erf_rr_arb_formal.sv
n10: read_slang -G N=10 --top erf_rr_arb_formal erf_rr_arb.v erf_rr_arb_formal.sv
prep -flatten -top erf_rr_arb_formal
memory_map
opt -fast

[files]
rtl/common/erf_rr_arb.v
dv/formal/erf_rr_arb_formal.sv

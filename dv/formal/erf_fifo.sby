[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -G DEPTH=3 --top erf_fifo_formal erf_fifo.v erf_fifo_formal.sv
depth4: read_slang -G DEPTH=4 --top erf_fifo_formal erf_fifo.v erf_fifo_formal.sv
prep -flatten -top erf_fifo_formal
memory_map
opt -fast

[files]
rtl/common/erf_fifo.v
dv/formal/erf_fifo_formal.sv

[tasks]
circ64

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G CIRC=64 --top erf_obuf_formal erf_ram_sp_tile.v erf_ram_sp.v erf_crc32c.v erf_obuf.v erf_obuf_formal.sv
prep -flatten -top erf_obuf_formal
cutpoint -noscopeinfo w:u_dut.crc_match
memory_map
opt -fast

[files]
rtl/common/erf_defs.vh
rtl/common/erf_asap7_sp_shapes.vh
rtl/common/erf_asap7_tiling.vh
rtl/common/erf_ram_sp_tile.v
rtl/common/erf_ram_sp.v
rtl/bus/erf_crc32c.v
rtl/bus/erf_obuf.v
dv/formal/erf_obuf_formal.sv

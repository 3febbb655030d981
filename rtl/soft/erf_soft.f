// soft assembler and LLR mapper
rtl/soft/erf_soft_popcount.v
rtl/soft/erf_soft_asm.v
rtl/soft/erf_llr_map.v

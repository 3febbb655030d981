// LDPC decoder
rtl/ldpc/erf_ldpc_shifter.v
rtl/ldpc/erf_ldpc_popcount.v
rtl/ldpc/erf_ldpc_scoreboard.v
rtl/ldpc/erf_ldpc_code_table.v
rtl/ldpc/erf_ldpc_fetch.v
rtl/ldpc/erf_ldpc_channel.v
rtl/ldpc/erf_ldpc_synd.v
rtl/ldpc/erf_ldpc_final.v
rtl/ldpc/erf_ldpc_pass1.v
rtl/ldpc/erf_ldpc_pass2.v
rtl/ldpc/erf_ldpc_app_mem.v
rtl/ldpc/erf_ldpc_chk_mem.v
rtl/ldpc/erf_ldpc_ctrl.v
rtl/ldpc/erf_ldpc_dec.v

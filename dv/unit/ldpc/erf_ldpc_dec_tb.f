-f rtl/common/erf_common.f
-f rtl/ldpc/erf_ldpc.f
dv/sva/erf_warmup.sv
dv/sva/erf_ram_1r1w_checker.sv
dv/sva/erf_ram_sp_checker.sv
dv/unit/ldpc/erf_ldpc_dec_tb.sv
dv/sva/erf_ldpc_scoreboard_checker.sv
dv/sva/erf_ldpc_mem_checker.sv
dv/sva/erf_ldpc_handshake_checker.sv
dv/sva/erf_ldpc_arith_checker.sv

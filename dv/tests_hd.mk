# Hard decoder unit tests

# bit-flip core against the model's vectors in dv/unit/hd/vectors_cZ
UNIT_TESTS += hd_core_c64 hd_core_c128 hd_core_c256
hd_core_c64_FILES := dv/unit/hd/erf_hd_core_tb.f
hd_core_c64_TOP := erf_hd_core_tb
hd_core_c64_DUT := erf_hd_core
hd_core_c64_SEEDS := 1 2 3
hd_core_c64_PARAMS := CIRC=64
hd_core_c64_TIMEOUT := 120
hd_core_c128_FILES := dv/unit/hd/erf_hd_core_tb.f
hd_core_c128_TOP := erf_hd_core_tb
hd_core_c128_DUT := erf_hd_core
hd_core_c128_SEEDS := 1 2
hd_core_c128_PARAMS := CIRC=128
hd_core_c128_TIMEOUT := 120
hd_core_c256_FILES := dv/unit/hd/erf_hd_core_tb.f
hd_core_c256_TOP := erf_hd_core_tb
hd_core_c256_DUT := erf_hd_core
hd_core_c256_SEEDS := 1 2
hd_core_c256_PARAMS := CIRC=256
hd_core_c256_TIMEOUT := 120

# input unit with the column table, against the model's arrival syndromes
UNIT_TESTS += hd_in_c64 hd_in_c128 hd_in_c256
hd_in_c64_FILES := dv/unit/hd/erf_hd_in_tb.f
hd_in_c64_TOP := erf_hd_in_tb
hd_in_c64_DUT := erf_hd_in
hd_in_c64_SEEDS := 1 2
hd_in_c64_PARAMS := CIRC=64
hd_in_c128_FILES := dv/unit/hd/erf_hd_in_tb.f
hd_in_c128_TOP := erf_hd_in_tb
hd_in_c128_DUT := erf_hd_in
hd_in_c128_SEEDS := 1
hd_in_c128_PARAMS := CIRC=128
hd_in_c256_FILES := dv/unit/hd/erf_hd_in_tb.f
hd_in_c256_TOP := erf_hd_in_tb
hd_in_c256_DUT := erf_hd_in
hd_in_c256_SEEDS := 1
hd_in_c256_PARAMS := CIRC=256

# frame buffers and output together, with a stand-in input and core
UNIT_TESTS += hd_frames_c64 hd_frames_c128 hd_frames_c256
hd_frames_c64_FILES := dv/unit/hd/erf_hd_frames_tb.f
hd_frames_c64_TOP := erf_hd_frames_tb
hd_frames_c64_DUT := erf_hd_frames
hd_frames_c64_SEEDS := 1 2
hd_frames_c64_PARAMS := CIRC=64
hd_frames_c64_TIMEOUT := 120
hd_frames_c128_FILES := dv/unit/hd/erf_hd_frames_tb.f
hd_frames_c128_TOP := erf_hd_frames_tb
hd_frames_c128_DUT := erf_hd_frames
hd_frames_c128_SEEDS := 1
hd_frames_c128_PARAMS := CIRC=128
hd_frames_c128_TIMEOUT := 120
hd_frames_c256_FILES := dv/unit/hd/erf_hd_frames_tb.f
hd_frames_c256_TOP := erf_hd_frames_tb
hd_frames_c256_DUT := erf_hd_frames
hd_frames_c256_SEEDS := 1
hd_frames_c256_PARAMS := CIRC=256
hd_frames_c256_TIMEOUT := 120

# the macro build at CIRC 64, whose banks are deepened to map to register-file tiles
UNIT_TESTS += hd_frames_c64_asap7
hd_frames_c64_asap7_FILES := rtl/hd/erf_hd_asap7.f dv/unit/hd/erf_hd_frames_tb.f
hd_frames_c64_asap7_TOP := erf_hd_frames_tb
hd_frames_c64_asap7_DUT := erf_hd_frames
hd_frames_c64_asap7_SEEDS := 1 2
hd_frames_c64_asap7_PARAMS := CIRC=64
hd_frames_c64_asap7_TIMEOUT := 120

# register walk with the column table
UNIT_TESTS += hd_regs_c64 hd_regs_c256
hd_regs_c64_FILES := dv/unit/hd/erf_hd_regs_tb.f
hd_regs_c64_TOP := erf_hd_regs_tb
hd_regs_c64_DUT := erf_hd_regs
hd_regs_c64_SEEDS := 1 2
hd_regs_c64_PARAMS := CIRC=64
hd_regs_c256_FILES := dv/unit/hd/erf_hd_regs_tb.f
hd_regs_c256_TOP := erf_hd_regs_tb
hd_regs_c256_DUT := erf_hd_regs
hd_regs_c256_SEEDS := 1
hd_regs_c256_PARAMS := CIRC=256

# Block tests of erf_hd_top. Each runs one model case from dv/tests/cases through the block testbench, with the
# input gaps and output backpressure that its plusargs set, or with no case the test that TEST names.
HD_TB_FILES := dv/tb_hd/erf_hd_tb.f
HD_TB_CSRC := dv/tb_hd/erf_hd_regs_header.c
HD_GAPPED := IN_GAP=30 OUT_READY=70
HD_STREAMING := IN_GAP=0 OUT_READY=100

# $(1) test name, $(2) case or nothing, $(3) plusargs, $(4) seeds, $(5) CIRC
define hd_top_test
TOP_TESTS += $(1)
$(1)_FILES := $$(HD_TB_FILES)
$(1)_CSRC := $$(HD_TB_CSRC)
$(1)_TOP := erf_hd_tb_top
$(1)_DUT := erf_hd_top
$(1)_SEEDS := $(4)
$(1)_PLUSARGS := $(if $(2),CASE_DIR=dv/tests/cases/hd_$(2)) $(3)
$(1)_PARAMS := CIRC=$(5)
$(1)_TIMEOUT := 300
endef

$(eval $(call hd_top_test,hd_top_outcomes,outcomes,$(HD_GAPPED),1 2 3,64))
$(eval $(call hd_top_test,hd_top_outcomes_streaming,outcomes,$(HD_STREAMING),1,64))
$(eval $(call hd_top_test,hd_top_hd1_stop_rules,stop_rules,$(HD_GAPPED),1 2,64))
$(eval $(call hd_top_test,hd_top_hd3_last_group,last_group,$(HD_GAPPED),1 2,64))
$(eval $(call hd_top_test,hd_top_length,length,$(HD_GAPPED),1 2 3,64))
$(eval $(call hd_top_test,hd_top_outside,outside,$(HD_GAPPED),1 2,64))
$(eval $(call hd_top_test,hd_top_settings,settings,$(HD_GAPPED),1 2,64))
$(eval $(call hd_top_test,hd_top_disable,disable,$(HD_GAPPED) INJECT=table_refused,1 2,64))
$(eval $(call hd_top_test,hd_top_registers,registers,$(HD_GAPPED) INJECT=apb_rules,1 2,64))
$(eval $(call hd_top_test,hd_top_default_schedule,default_schedule,$(HD_GAPPED),1 2,64))
$(eval $(call hd_top_test,hd_top_nand,nand,$(HD_GAPPED),1,64))

# resets with a packet half in at the input and half out at the output
$(eval $(call hd_top_test,hd_top_hd5_reset_in,reset_in,$(HD_GAPPED),1 2 3,64))
$(eval $(call hd_top_test,hd_top_hd5_reset_out,reset_out,$(HD_GAPPED) RESET_AT=out,1 2 3,64))
$(eval $(call hd_top_test,hd_top_hd5_reset_out_streaming,reset_out,$(HD_STREAMING) RESET_AT=out,1,64))
$(eval $(call hd_top_test,hd_top_hd5_reset_random,reset_out,$(HD_GAPPED) RESET_AT=random,1 2 3,64))
$(eval $(call hd_top_test,hd_top_reset_registers,reset_registers,$(HD_GAPPED) RESET_AT=random,1 2 3,64))
# reset with the ring of frame buffers full behind a slow consumer, then with a frame in the core
$(eval $(call hd_top_test,hd_top_reset_roles,reset_roles,IN_GAP=0 OUT_READY=10,1 2,64))

# Six packets open at once, the most the block holds: short packets closed by the next first beat while the output
# is rarely ready.
$(eval $(call hd_top_test,hd_top_open_max,open_max,IN_GAP=0 OUT_READY=5,1 2,64))

# random traffic, and input and core busy on different frames with the output always ready
$(eval $(call hd_top_test,hd_top_random,random,$(HD_GAPPED),1 2 3,64))
$(eval $(call hd_top_test,hd_top_random_backpressure,random,IN_GAP=60 GAP_MAX=8 OUT_READY=30,4 5,64))
$(eval $(call hd_top_test,hd_top_hd4_busy,busy,$(HD_STREAMING),1 2,64))
$(eval $(call hd_top_test,hd_top_random_c128,random_c128,$(HD_GAPPED),1 2,128))

# random traffic in the macro build at CIRC 64
$(eval $(call hd_top_test,hd_top_random_asap7,random,$(HD_GAPPED),1 2,64))
hd_top_random_asap7_FILES := rtl/hd/erf_hd_asap7.f $(HD_TB_FILES)

# line rate at CIRC 256, input always valid and output always ready: at least 99 % of cycles take a beat
$(eval $(call hd_top_test,hd_top_hd2_line_rate_c256,line_rate_c256,$(HD_STREAMING) LINE_RATE_MIN=99,1,256))
$(eval $(call hd_top_test,hd_top_hd2_line_rate_clean_c256,line_rate_clean_c256,$(HD_STREAMING) LINE_RATE_MIN=99,1,256))

# the register header sw/erf_hd_regs.h against the specification, then every register at the header's addresses
$(foreach c,64 256,$(eval $(call hd_top_test,hd_top_register_map_c$(c),,TEST=register_map,1,$(c))))

# Block tests that fail for a reason in the known issues. make test runs them and prints their results apart.
HD_KNOWN_FAILING :=

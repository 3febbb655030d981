# LDPC decoder unit tests. Each run writes its vectors from the reference model into build/ldpc first.

LDPC_FILES := dv/unit/ldpc/erf_ldpc_dec_tb.f

# $(1) test name, $(2) seeds, $(3) parameters
define ldpc_test
UNIT_TESTS += $(1)
$(1)_FILES := $$(LDPC_FILES)
$(1)_TOP := erf_ldpc_dec_tb
$(1)_DUT := erf_ldpc_dec
$(1)_SEEDS := $(2)
$(1)_PARAMS := $(3)
$(1)_TIMEOUT := 900
endef

$(eval $(call ldpc_test,ldpc_dec,1 2,CIRC=64 SOFT_BITS=3 CONTEXTS=4))
$(eval $(call ldpc_test,ldpc_dec_soft2,1,CIRC=64 SOFT_BITS=2 CONTEXTS=4))
$(eval $(call ldpc_test,ldpc_dec_c128,1,CIRC=128 SOFT_BITS=2 CONTEXTS=32))
$(eval $(call ldpc_test,ldpc_dec_c256,1,CIRC=256 SOFT_BITS=3 CONTEXTS=32))
$(eval $(call ldpc_test,ldpc_dec_raid,1,CIRC=64 SOFT_BITS=3 CONTEXTS=4 RAID=1))

UNIT_TESTS += ldpc_dec_asap7
ldpc_dec_asap7_FILES := rtl/erf_asap7.f $(LDPC_FILES)
ldpc_dec_asap7_TOP := erf_ldpc_dec_tb
ldpc_dec_asap7_DUT := erf_ldpc_dec
ldpc_dec_asap7_SEEDS := 1
ldpc_dec_asap7_PARAMS := CIRC=64 SOFT_BITS=3 CONTEXTS=4
ldpc_dec_asap7_TIMEOUT := 900

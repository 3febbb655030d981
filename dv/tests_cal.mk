# Threshold calibration unit tests. Each run writes its vectors from the reference model into build/cal first.

CAL_FILES := dv/unit/cal/erf_thr_cal_tb.f

# $(1) test name, $(2) seeds, $(3) parameters, $(4) extra file lists
define cal_test
UNIT_TESTS += $(1)
$(1)_FILES := $(4) $$(CAL_FILES)
$(1)_TOP := erf_thr_cal_tb
$(1)_DUT := erf_thr_cal
$(1)_SEEDS := $(2)
$(1)_PARAMS := $(3)
endef

$(eval $(call cal_test,thr_cal,1 2 3,CONTEXTS=32,))
$(eval $(call cal_test,thr_cal_x4,1 2,CONTEXTS=4,))
$(eval $(call cal_test,thr_cal_asap7,1,CONTEXTS=32,rtl/erf_asap7.f))

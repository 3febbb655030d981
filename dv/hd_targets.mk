# Hard decoder targets at CIRC 256, run outside CI by make hd-targets

HD_TARGET_CASES := $(TARGET_BUILD)/hd_target_cases
HD_TARGET_REPORT := $(TARGET_BUILD)/test/hd_targets_report.txt
HD_TARGET_SETS := r0 r1 r2 r3 r4 r5 r6
HD_TARGET_COUNT ?= 1000
# The sets with the most iterations start first, since the model takes longest on them.
HD_TARGET_ORDER := r6 r5 r4 r3 r2 r1 r0

# $(1) set
define hd_target_test
TARGET_TESTS += hd_target_$(1)
hd_target_$(1)_FILES := $$(HD_TB_FILES)
hd_target_$(1)_TOP := erf_hd_tb_top
hd_target_$(1)_DUT := erf_hd_top
hd_target_$(1)_SEEDS := 1
hd_target_$(1)_PLUSARGS := CASE_DIR=$(HD_TARGET_CASES)/$(1) TIMING=$(TARGET_BUILD)/test/hd_target_$(1)/seed1.timing \
  MAX_CYCLES=40000000 $(HD_STREAMING) $(if $(filter r0 r1,$(1)),,SPACED)
hd_target_$(1)_PARAMS := CIRC=256
hd_target_$(1)_TIMEOUT := 3600

.PHONY: hd-target-case-$(1)
hd-target-case-$(1):
	@mkdir -p $(HD_TARGET_CASES) $(TARGET_BUILD)/test/hd_target_$(1)
	@rm -f $(TARGET_BUILD)/test/hd_target_$(1)/seed1.timing
	@cd $$(ROOT) && $$(PYTHON) dv/tests/hd_targets.py cases $(1) --count $(HD_TARGET_COUNT) \
	  --out $(HD_TARGET_CASES) > $(HD_TARGET_CASES)/$(1).log 2>&1 \
	  || { cat $(HD_TARGET_CASES)/$(1).log; echo "hd-targets: the reference model failed on $(1)"; exit 1; }
	@cat $(HD_TARGET_CASES)/$(1).log

sim-hd_target_$(1)-1: hd-target-case-$(1)
endef

$(foreach s,$(HD_TARGET_SETS),$(eval $(call hd_target_test,$(s))))

# A run passes on the scoreboard's checks alone. A missed target is printed as missed and does not fail the run.
.PHONY: hd-target-report
hd-target-report: $(foreach s,$(HD_TARGET_ORDER),sim-hd_target_$(s)-1)
	@cd $(ROOT) && $(PYTHON) dv/tests/hd_targets.py report --cases $(HD_TARGET_CASES) --runs $(TARGET_BUILD)/test \
	  --out $(HD_TARGET_REPORT) $(HD_TARGET_SETS)

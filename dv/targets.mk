# Stressed-set targets, run outside CI by make targets

# This file is read before the tool include that sets BUILD, so the build folder is found here the same way as for
# the top-level cases.
TARGET_BUILD := $(abspath $(or $(BUILD),build))
TARGET_CASES := $(TARGET_BUILD)/target_cases
TARGET_PROGRAMS := adaptive static
TARGET_PAGES := 300
# The product decodes 4 KiB codewords, so the figure of record is at CIRC 256. TARGET_CIRC=64 selects and runs the set
# at the layout size instead.
TARGET_CIRC ?= 256
TARGET_REPORT := $(TARGET_BUILD)/test/targets_report.txt

# The static program's stream takes about 15 million cycles at CIRC 64, and a page moves four times as many beats at
# CIRC 256, so the watchdog and the case's wait limit are raised for these two runs only. REORDER lets the jobs of one
# die wait for each other while the other dies go on.
TARGET_PLUSARGS := REORDER MAX_CYCLES=240000000 CASE_CYCLES=80000000

# $(1) program
define target_test
TARGET_TESTS += target_$(1)
target_$(1)_FILES := $$(TOP_FILES)
target_$(1)_CSRC := $$(TOP_CSRC)
target_$(1)_TOP := erf_tb_top
target_$(1)_DUT := erf_top
target_$(1)_SEEDS := 1
target_$(1)_PLUSARGS := TEST=case CASE_DIR=$(TARGET_CASES)/$(1) RESULTS=$(TARGET_BUILD)/test/target_$(1)/seed1.results \
  $(TARGET_PLUSARGS)
target_$(1)_PARAMS := CIRC=$(TARGET_CIRC)
target_$(1)_TIMEOUT := 14400
endef

$(foreach p,$(TARGET_PROGRAMS),$(eval $(call target_test,$(p))))

# The set is written afresh for every run, and results of an earlier run are removed before the new ones.
.PHONY: target-cases
target-cases:
	@cd $(ROOT) && mkdir -p $(TARGET_CASES) && date +%s > $(TARGET_CASES)/start_time
	@cd $(ROOT) && rm -f $(foreach p,$(TARGET_PROGRAMS),$(BUILD)/test/target_$(p)/seed1.results) $(TARGET_REPORT)
	@cd $(ROOT)/model && $(PYTHON) -m erf_model targets --circ $(TARGET_CIRC) --out $(TARGET_CASES) \
	  > $(TARGET_CASES)/model.log 2>&1 \
	  || { cat $(TARGET_CASES)/model.log; echo "targets: the reference model failed"; exit 1; }
	@cd $(ROOT) && start=$$(cat $(TARGET_CASES)/start_time) && \
	  echo "targets: stressed set written to $(TARGET_CASES) in $$(( $$(date +%s) - start )) s"

$(foreach p,$(TARGET_PROGRAMS),$(eval sim-target_$(p)-1: target-cases))

# A run passes on the scoreboard's checks alone. A missed target is printed as missed and does not fail the run.
.PHONY: target-report
target-report: $(foreach p,$(TARGET_PROGRAMS),sim-target_$(p)-1)
	@cd $(ROOT) && status=0; \
	  for p in $(TARGET_PROGRAMS); do grep -q '^PASS' $(BUILD)/test/target_$$p/seed1.result || status=1; done; \
	  $(PYTHON) dv/tests/target_report.py --pages $(TARGET_PAGES) --out $(TARGET_REPORT) \
	    $(foreach p,$(TARGET_PROGRAMS),--program $(p) $(BUILD)/test/target_$(p)/seed1.results) || status=1; \
	  echo "targets: wall time $$(( $$(date +%s) - $$(cat $(TARGET_CASES)/start_time) )) s, logs in $(BUILD)/test/target_*"; \
	  if [ $$status -eq 0 ]; then echo "targets: both runs passed every scoreboard check"; \
	  else echo "targets: FAILED, see the run results above"; exit 1; fi

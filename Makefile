# Suhl-ERF build and check targets. Tool commands live in tools/flow.mk, tests in dv/tests.mk.

.DEFAULT_GOAL := help

include dv/tests.mk
include dv/targets.mk
include dv/hd_targets.mk
include tools/flow.mk

.PHONY: help lint lint-regs-header lint-common elab elab-common test test-unit test-model clean
.PHONY: coverage formal mutants synth synth-unit timing-doc pnr pnr-hd pnr-hd-gate targets hd-targets

# Units whose mutants run in CI. make mutants MUTANT_UNITS=hd runs the hard decoder's rows alone.
MUTANT_UNITS ?= bus cal common flow hd io ldpc raid soft top
MUTANT_JOBS ?= 4

help:
	@echo "make lint         lint every shipped build of erf_top and compile the register header's checks"
	@echo "make lint-regs-header  compile sw/erf_regs.h and sw/erf_hd_regs.h with their static checks and the register"
	@echo "                  map tests' C files"
	@echo "make lint-common  lint the common blocks under their own top"
	@echo "make elab         check erf_top for latches, loops, undriven and multiply driven nets"
	@echo "make elab-common  the same for the common blocks"
	@echo "make test         run every test in dv/tests.mk"
	@echo "make test-unit    run the unit tests only"
	@echo "make test-model   run the reference model's self-test"
	@echo "make test-NAME    run one test on all its seeds"
	@echo "make coverage     line, branch and cover-point coverage of the tests, per unit"
	@echo "make formal       prove the properties in dv/formal"
	@echo "make targets      stressed-set recovery, reads and latency of the adaptive and static programs (not in CI)"
	@echo "make hd-targets   line rate, correction, frame error rate and latency of the hard decoder (not in CI)"
	@echo "make mutants      run the mutants of the units in MUTANT_UNITS against their tests"
	@echo "make synth        synthesize the full-size design and the hard decoder for ASAP7 and summarize them"
	@echo "make synth-unit   the same for one module: UNIT=module PARAMS=\"NAME=VALUE ...\" [LIST=\"lists\"]"
	@echo "make synth-hd     synthesize the hard decoder alone at CIRC 256"
	@echo "make timing-doc   write the results of the last make synth into doc/timing.rst"
	@echo "make pnr          lay out and prove every unit of both blocks at CIRC 64, and run both netlists (not in CI)"
	@echo "make pnr-UNIT     the same for one unit module, for example make pnr-erf_regs"
	@echo "make pnr-hd       the hard decoder's part of make pnr alone"
	@echo "make pnr-hd-gate  run the hard decoder's CIRC 64 netlist from reset and through one block test"
	@echo "make clean        remove build/"

lint: $(LINT_TARGETS) lint-regs-header
	@echo "lint: all builds clean"

# The headers must compile as C99 and pass their static checks. Their values are checked against the specification
# and the design by the register map tests.
lint-regs-header:
	@mkdir -p $(BUILD)/lint
	@cd $(ROOT) && $(CC) -std=c99 -Wall -Wextra -Werror -Isw -c dv/check_regs_header.c \
	  -o $(BUILD)/lint/check_regs_header.o
	@cd $(ROOT) && $(CC) -std=c99 -Wall -Wextra -Werror -c $(TOP_CSRC) -o $(BUILD)/lint/erf_regs_header.o
	@cd $(ROOT) && $(CC) -std=c99 -Wall -Wextra -Werror -Isw -c dv/check_hd_regs_header.c \
	  -o $(BUILD)/lint/check_hd_regs_header.o
	@cd $(ROOT) && $(CC) -std=c99 -Wall -Wextra -Werror -c $(HD_TB_CSRC) -o $(BUILD)/lint/erf_hd_regs_header.o
	@echo "lint: register header clean"

lint-common: $(LINT_COMMON_TARGETS)
	@echo "lint: common blocks clean"

elab: $(ELAB_TARGETS)
	@echo "elab: all builds clean"

elab-common: $(ELAB_COMMON_TARGETS)
	@echo "elab: common blocks clean"

# The known-failing tests run too, and their summary is printed without failing the target.
test: $(ALL_RUNS) sim-model_selftest-0
	@$(if $(KNOWN_FAILING),tools/summarize_tests.sh $(BUILD)/test known-failing-not-counted \
	  $(call test_runs,$(KNOWN_FAILING)) || true)
	@tools/summarize_tests.sh $(BUILD)/test test $(if $(TOP_TESTS),,--no-top) \
	  $(call test_runs,$(filter-out $(KNOWN_FAILING),$(ALL_TESTS))) model_selftest/0

test-unit: $(UNIT_RUNS)
	@tools/summarize_tests.sh $(BUILD)/test test-unit $(call test_runs,$(UNIT_TESTS))

test-model: sim-model_selftest-0
	@tools/summarize_tests.sh $(BUILD)/test test-model model_selftest/0

clean:
	rm -rf build

mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then \
	  echo "mutants: no unit has joined yet (MUTANT_UNITS is empty), so nothing was checked"; exit 1; fi
	@cd $(ROOT) && $(PYTHON) dv/mutants/mutate.py run --units $(call commas,$(MUTANT_UNITS)) --jobs $(MUTANT_JOBS)

# Both blocks are synthesized even if the first fails.
synth:
	@status=0; $(MAKE) --no-print-directory synth-full || status=1; \
	  $(MAKE) --no-print-directory synth-hd || status=1; exit $$status

synth-unit: synth-one

# the measured part of doc/timing.rst, from the last make synth
timing-doc:
	@cd $(ROOT) && $(PYTHON) syn/timing_doc.py --run $(BUILD)/synth/$(TOP) --params $(SYNTH_PARAMS) --sdc syn/erf.sdc \
	  --doc doc/timing.rst

coverage: coverage-report

targets: target-report

hd-targets: hd-target-report

formal: $(FORMAL_TARGETS)
	@echo "formal: all proofs passed"

# Layout sign-off, outside CI. Every unit in PNR_UNITS is synthesized, laid out, checked and proved on its own, then
# the synthesized top runs at gate level, and the hard decoder's units follow. A failing unit does not stop the others.
# The units must be the unit modules of the synthesized top, so none is left out.
pnr:
	@status=0; for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	  if $(MAKE) --no-print-directory pnr-synth-top && $(MAKE) --no-print-directory pnr-gate-netlist; then \
	    $(MAKE) --no-print-directory pnr-gate-reset || status=1; \
	    $(MAKE) --no-print-directory pnr-gate-test || status=1; \
	  else status=1; fi; \
	  $(PYTHON) syn/pnr_report.py --summary $(PNR_DIR) --units $(PNR_UNITS) \
	    --top-summary $(GATE_DIR)/synth/summary.json || status=1; \
	  $(MAKE) --no-print-directory pnr-hd || status=1; \
	  if [ $$status -eq 0 ]; then \
	    echo "pnr: every unit of both blocks signed off, and both netlists passed at gate level"; \
	  else echo "pnr: FAILED"; fi; exit $$status

# The hard decoder's units, laid out and proved like those of erf_top, then its netlist at gate level. A failing unit
# does not stop the others.
pnr-hd:
	@status=0; for unit in $(PNR_HD_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	  $(MAKE) --no-print-directory pnr-hd-gate || status=1; \
	  $(PYTHON) syn/pnr_report.py --summary $(PNR_DIR) --units $(PNR_HD_UNITS) \
	    --top-summary $(HD_GATE_DIR)/synth/summary.json --wiring $(PNR_HD_WIRING) || status=1; \
	  if [ $$status -eq 0 ]; then \
	    echo "pnr-hd: every unit of $(HD_TOP) signed off, and its netlist passed at gate level"; \
	  else echo "pnr-hd: FAILED"; fi; exit $$status

# Gate level of the hard decoder at the layout's CIRC, outside CI: its netlist from an unknown state through reset,
# and one block test. Both runs are made even if the first fails.
pnr-hd-gate:
	@$(MAKE) --no-print-directory pnr-hd-synth-top
	@$(MAKE) --no-print-directory pnr-hd-gate-netlist
	@status=0; $(MAKE) --no-print-directory pnr-hd-gate-reset || status=1; \
	  $(MAKE) --no-print-directory pnr-hd-gate-test || status=1; \
	  if [ $$status -eq 0 ]; then echo "pnr: the netlist of erf_hd_top passed at gate level"; \
	  else echo "pnr: erf_hd_top at gate level FAILED"; fi; exit $$status

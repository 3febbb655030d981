# Commands of Poppy, gatesyn, laypnr, eqcheck, Verilator and slang for the Suhl-ERF Makefile

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BUILD := $(ROOT)/build
PYTHON ?= python3

POPPY ?= poppy
GATESYN ?= gatesyn
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang

TOP := erf_top
COMMON_TOP := erf_common_top
RTL_LIST := rtl/erf.f
ASAP7_LIST := rtl/erf_asap7.f
COMMON_LIST := dv/unit/common/erf_common_top.f
WAIVERS := rtl/lint_waivers.vlt
ASAP7_MODELS := $(shell cd $(ROOT) && $(PYTHON) tools/flist.py $(ASAP7_LIST))

# Shipped builds: CIRC, CONTEXTS, SOFT_BITS and STRIPE_MAX each at both ends of their tested range, the default, and
# the macro build at the place-and-route size.
CORNERS := $(foreach c,64 256,$(foreach x,4 32,$(foreach s,2 3,$(foreach r,4 31,c$(c)-x$(x)-s$(s)-r$(r)))))
corner_field = $(patsubst $(2)%,%,$(filter $(2)%,$(subst -, ,$(1))))
corner_params = CIRC=$(call corner_field,$(1),c) CONTEXTS=$(call corner_field,$(1),x) \
  SOFT_BITS=$(call corner_field,$(1),s) STRIPE_MAX=$(call corner_field,$(1),r)
LOW_CORNER := c64-x4-s2-r4
# A context count that is not a power of two, so that no context select may rely on an index past the last context
ODD_CONTEXTS := c64-x12-s3-r4
ASAP7_PARAMS := CIRC=64
LINT_BUILDS := default $(CORNERS) $(ODD_CONTEXTS) asap7
ELAB_BUILDS := default $(LOW_CORNER) $(ODD_CONTEXTS) asap7

# Modules that elaboration keeps as black boxes, such as a clock gate cell.
ELAB_BLACKBOXES ?=

SIM_TIMEOUT ?= 600
# A limit in seconds that replaces every test's own, for runs of mutants
SIM_TIMEOUT_OVERRIDE ?=

# ---------------------------------------------------------------------------------------------------------------------
# lint

VERILATOR_LINT = $(VERILATOR) --lint-only -Wall
# slang waivers, each with its reason
# unused-but-set-net: the RAM wrappers collect the never-read pad bits of macro tiles in nets named unused_*, which
# Verilator's UNUSEDSIGNAL check accepts by name and still checks for every other net.
SLANG_WAIVERS := -Wno-unused-but-set-net
SLANG_LINT = $(SLANG) --std 1364-2005 -Weverything -Werror --error-limit 0 $(SLANG_WAIVERS)

# $(1) build name, $(2) top, $(3) file lists, $(4) parameters, $(5) prerequisite
define lint_rules
.PHONY: lint-verilator-$(1) lint-slang-$(1)
lint-verilator-$(1): $(5)
	@mkdir -p $(BUILD)/lint
	@cd $(ROOT) && status=0; $(VERILATOR_LINT) --top-module $(2) $(addprefix -G,$(4)) $(addprefix -f ,$(3)) \
	  $(WAIVERS) > $(BUILD)/lint/verilator-$(1).log 2>&1 || status=$$$$?; \
	  if [ $$$$status -eq 0 ] && ! grep -q '^%' $(BUILD)/lint/verilator-$(1).log; then \
	    echo "lint: Verilator $(1) clean"; \
	  else \
	    cat $(BUILD)/lint/verilator-$(1).log; echo "lint: Verilator $(1) FAILED (exit $$$$status)"; exit 1; \
	  fi

lint-slang-$(1): $(5)
	@mkdir -p $(BUILD)/lint
	@cd $(ROOT) && status=0; $(SLANG_LINT) --top $(2) $(addprefix -G ,$(4)) $(addprefix -f ,$(3)) \
	  > $(BUILD)/lint/slang-$(1).log 2>&1 || status=$$$$?; \
	  if [ $$$$status -eq 0 ] && grep -q '^Build succeeded: 0 errors, 0 warnings$$$$' $(BUILD)/lint/slang-$(1).log; then \
	    echo "lint: slang $(1) clean"; \
	  else \
	    cat $(BUILD)/lint/slang-$(1).log; echo "lint: slang $(1) FAILED (exit $$$$status)"; exit 1; \
	  fi
endef

build_params = $(if $(filter default,$(1)),,$(if $(filter asap7,$(1)),$(ASAP7_PARAMS),$(call corner_params,$(1))))
build_lists = $(RTL_LIST) $(if $(filter asap7,$(1)),$(ASAP7_LIST))

$(foreach b,$(LINT_BUILDS),$(eval $(call lint_rules,$(b),$(TOP),$(call build_lists,$(b)),$(call build_params,$(b)),top-check)))
$(eval $(call lint_rules,common,$(COMMON_TOP),$(COMMON_LIST),,))
$(eval $(call lint_rules,common-asap7,$(COMMON_TOP),$(COMMON_LIST) $(ASAP7_LIST),,))

LINT_TARGETS := $(foreach b,$(LINT_BUILDS),lint-verilator-$(b) lint-slang-$(b))
LINT_COMMON_TARGETS := $(foreach b,common common-asap7,lint-verilator-$(b) lint-slang-$(b))

.PHONY: top-check
top-check:
	@cd $(ROOT) && if $(PYTHON) tools/flist.py $(RTL_LIST) | xargs grep -qsE '^\s*module\s+$(TOP)\b'; then true; else \
	  echo "$(TOP) is not in any file of $(RTL_LIST) yet, so the full design cannot be checked."; \
	  echo "make lint-common and make elab-common check the common blocks alone."; exit 1; fi

# ---------------------------------------------------------------------------------------------------------------------
# elaboration: gatesyn refuses latches, loops, undriven and multiply driven nets, and check_elab.py reads its report

GATESYN_LINT = $(GATESYN) --run-record $(BUILD)/elab/$(1).json lint --top $(2) --rules chip --no-latches \
  $(addprefix --blackbox ,$(ELAB_BLACKBOXES))

# $(1) build name, $(2) top, $(3) file list, $(4) parameters, $(5) macros on, $(6) prerequisite
define elab_rule
.PHONY: elab-build-$(1)
elab-build-$(1): $(6)
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/$(1).json $(BUILD)/elab/$(1).log
	@cd $(ROOT) && status=0; $(call GATESYN_LINT,$(1),$(2)) $(addprefix -G ,$(4)) \
	  $(if $(5),-D ERF_ASAP7_MACROS $(addprefix --ours ,$(ASAP7_MODELS))) -f $(3) \
	  > $(BUILD)/elab/$(1).log 2>&1 || status=$$$$?; \
	  $(PYTHON) tools/check_elab.py --name $(1) --log $(BUILD)/elab/$(1).log --record $(BUILD)/elab/$(1).json \
	    --status $$$$status
endef

$(foreach b,$(ELAB_BUILDS),$(eval $(call elab_rule,$(b),$(TOP),$(RTL_LIST),$(call build_params,$(b)),$(filter asap7,$(b)),top-check)))
$(eval $(call elab_rule,common,$(COMMON_TOP),$(COMMON_LIST),,,))
$(eval $(call elab_rule,common-asap7,$(COMMON_TOP),$(COMMON_LIST),,yes,))

ELAB_TARGETS := $(foreach b,$(ELAB_BUILDS),elab-build-$(b))
ELAB_COMMON_TARGETS := elab-build-common elab-build-common-asap7

# ---------------------------------------------------------------------------------------------------------------------
# hard decoder: lint and elaboration of erf_hd_top at each circulant size, and the macro build at the layout's size

HD_TOP := erf_hd_top
HD_LIST := rtl/hd/erf_hd.f
HD_ASAP7_LIST := rtl/hd/erf_hd_asap7.f
HD_CIRCS := 64 128 256
HD_ASAP7_CIRC := 64
HD_BUILDS := $(addprefix hd-c,$(HD_CIRCS)) hd-asap7

hd_params = CIRC=$(if $(filter hd-asap7,$(1)),$(HD_ASAP7_CIRC),$(patsubst hd-c%,%,$(1)))
hd_lists = $(HD_LIST) $(if $(filter hd-asap7,$(1)),$(HD_ASAP7_LIST))

$(foreach b,$(HD_BUILDS),$(eval $(call lint_rules,$(b),$(HD_TOP),$(call hd_lists,$(b)),$(call hd_params,$(b)),)))
$(foreach b,$(HD_BUILDS),$(eval $(call elab_rule,$(b),$(HD_TOP),$(HD_LIST),$(call hd_params,$(b)),$(filter hd-asap7,$(b)),)))

HD_LINT_TARGETS := $(foreach b,$(HD_BUILDS),lint-verilator-$(b) lint-slang-$(b))
HD_ELAB_TARGETS := $(foreach b,$(HD_BUILDS),elab-build-$(b))
LINT_TARGETS += $(HD_LINT_TARGETS)
ELAB_TARGETS += $(HD_ELAB_TARGETS)

.PHONY: lint-hd elab-hd
lint-hd: $(HD_LINT_TARGETS)
	@echo "lint: hard decoder builds clean"

elab-hd: $(HD_ELAB_TARGETS)
	@echo "elab: hard decoder builds clean"

# ---------------------------------------------------------------------------------------------------------------------
# simulation: one run per test and seed, judged by tools/judge_test.sh

ALL_TESTS = $(UNIT_TESTS) $(TOP_TESTS)
test_runs = $(foreach t,$(1),$(if $($(t)_SEEDS),$(foreach s,$($(t)_SEEDS),$(t)/$(s)),$(t)/none))

POPPY_SIM = $(POPPY) sim $(addprefix -f ,$($(1)_FILES)) $($(1)_CSRC) $(addprefix +define+,$($(1)_DEFINES)) \
  $(addprefix -G,$($(1)_PARAMS)) $(addprefix +,$($(1)_PLUSARGS)) --top $($(1)_TOP) --seed $(2) \
  --two-state=random:$(2) --two-state-module $($(1)_DUT) --status $(BUILD)/test/$(1)/seed$(2).status

# $(1) test, $(2) seed
define sim_rule
.PHONY: sim-$(1)-$(2)
sim-$(1)-$(2):
	@mkdir -p $(BUILD)/test/$(1)
	@rm -f $(BUILD)/test/$(1)/seed$(2).log $(BUILD)/test/$(1)/seed$(2).result $(BUILD)/test/$(1)/seed$(2).status
	@cd $(ROOT) && status=0; \
	  if [ -n "$($(1)_FILES)" ] && [ -n "$($(1)_TOP)" ] && [ -n "$($(1)_DUT)" ]; then \
	    timeout $(or $(SIM_TIMEOUT_OVERRIDE),$($(1)_TIMEOUT),$(SIM_TIMEOUT)) $(call POPPY_SIM,$(1),$(2)) \
	      > $(BUILD)/test/$(1)/seed$(2).log 2>&1 || status=$$$$?; \
	  else \
	    echo "dv/tests.mk: $(1) needs $(1)_FILES, $(1)_TOP and $(1)_DUT" > $(BUILD)/test/$(1)/seed$(2).log; status=2; \
	  fi; \
	  tools/judge_test.sh $(1) $(2) $$$$status $(BUILD)/test/$(1)/seed$(2).log $(BUILD)/test/$(1)/seed$(2).status \
	    > $(BUILD)/test/$(1)/seed$(2).result; \
	  cat $(BUILD)/test/$(1)/seed$(2).result
endef

$(foreach t,$(ALL_TESTS),$(foreach s,$($(t)_SEEDS),$(eval $(call sim_rule,$(t),$(s)))))
# runs that only make targets starts
$(foreach t,$(TARGET_TESTS),$(foreach s,$($(t)_SEEDS),$(eval $(call sim_rule,$(t),$(s)))))

# $(1) test
define test_rule
.PHONY: test-$(1)
test-$(1): $(foreach s,$($(1)_SEEDS),sim-$(1)-$(s))
	@cd $(ROOT) && tools/summarize_tests.sh $(BUILD)/test $(1) $(call test_runs,$(1))
endef

$(foreach t,$(ALL_TESTS),$(eval $(call test_rule,$(t))))

UNIT_RUNS = $(foreach t,$(UNIT_TESTS),$(foreach s,$($(t)_SEEDS),sim-$(t)-$(s)))
ALL_RUNS = $(foreach t,$(ALL_TESTS),$(foreach s,$($(t)_SEEDS),sim-$(t)-$(s)))

# Reference model self-test, judged like a simulation run
MODEL_SELFTEST_DIR := $(BUILD)/test/model_selftest

.PHONY: sim-model_selftest-0
sim-model_selftest-0:
	@mkdir -p $(MODEL_SELFTEST_DIR)
	@rm -f $(MODEL_SELFTEST_DIR)/seed0.log $(MODEL_SELFTEST_DIR)/seed0.result
	@cd $(ROOT) && status=0; PYTHONPATH=model timeout $(SIM_TIMEOUT) $(PYTHON) -m erf_model.selftest \
	  > $(MODEL_SELFTEST_DIR)/seed0.log 2>&1 || status=$$?; \
	  if [ $$status -eq 0 ] && grep -qE '^[0-9]+ passed, 0 failed$$' $(MODEL_SELFTEST_DIR)/seed0.log; then \
	    echo "PASS model_selftest"; \
	  else \
	    echo "FAIL model_selftest: exit $$status, $$(tail -1 $(MODEL_SELFTEST_DIR)/seed0.log | cut -c1-120)"; \
	  fi > $(MODEL_SELFTEST_DIR)/seed0.result; \
	  cat $(MODEL_SELFTEST_DIR)/seed0.result

# ---------------------------------------------------------------------------------------------------------------------
# synthesis: gatesyn runs tools/synth.tcl on the ASAP7 settings of syn/config.mk, and synth_report.py reads its reports

include $(ROOT)/syn/config.mk

# the full-size design
SYNTH_PARAMS := CIRC=256 CONTEXTS=32 SOFT_BITS=3 STRIPE_MAX=31
SYNTH_THREADS ?= 2

# make synth-unit UNIT=module PARAMS="NAME=VALUE ..." [LIST="file lists"]
UNIT ?=
PARAMS ?=
LIST ?= $(RTL_LIST)

comma := ,
space := $(subst ,, )
commas = $(subst $(space),$(comma),$(strip $(1)))
UNIT_DIR = $(BUILD)/synth/$(UNIT)$(if $(strip $(PARAMS)),-$(subst =,,$(subst $(space),-,$(strip $(PARAMS)))))

# $(1) folder, $(2) top, $(3) file lists, $(4) parameters, $(5) folder of the stages for equivalence checking
define run_synth
@if [ -z "$(FLOW_HOME)" ] || [ ! -d "$(PLATFORM_DIR)" ]; then \
	  echo "synth: FLOW_HOME does not lead to the asap7 platform ($(PLATFORM_DIR)), so nothing was synthesized"; exit 1; fi
@rm -rf $(1) && mkdir -p $(1)
@echo "synth: $(2) $(strip $(4)) into $(1)"
@cd $(ROOT) && status=0; $(GATESYN) --run-record $(1)/synth.json tools/synth.tcl top=$(2) out=$(1) \
	  lists=$(call commas,$(3)) params=$(call commas,$(4)) defines=ERF_ASAP7_MACROS \
	  libs=$(call commas,$(WC_LIB_FILES)) lefs=$(call commas,$(TECH_LEF) $(SC_LEF) $(ADDITIONAL_LEFS)) \
	  dont_use='$(call commas,$(DONT_USE_CELLS))' sdc=$(SDC_FILE) threads=$(SYNTH_THREADS) $(if $(5),stages=$(5)) \
	  > $(1)/synth.log 2>&1 || status=$$?; \
	  $(PYTHON) tools/synth_report.py --dir $(1) --top $(2) --status $$status
endef

.PHONY: synth-full synth-one
synth-full: top-check
	$(call run_synth,$(BUILD)/synth/$(TOP),$(TOP),$(RTL_LIST),$(SYNTH_PARAMS))

synth-one:
	@if [ -z "$(UNIT)" ]; then echo "make synth-unit needs UNIT=module, and PARAMS=\"NAME=VALUE ...\" if any"; exit 1; fi
	$(call run_synth,$(UNIT_DIR),$(UNIT),$(LIST),$(PARAMS))

# the hard decoder at full size, in a run of its own
HD_SYNTH_PARAMS := CIRC=256

.PHONY: synth-hd
synth-hd:
	$(call run_synth,$(BUILD)/synth/$(HD_TOP),$(HD_TOP),$(HD_LIST),$(HD_SYNTH_PARAMS))

# ---------------------------------------------------------------------------------------------------------------------
# coverage: Verilator builds each testbench with line, branch and user coverage, runs every top-level test and the
# decoder tests on their seeds, and coverage_report.py reads the merged data per unit

COV_DIR := $(BUILD)/coverage
COV_UNITS := flow io soft cal ldpc raid bus top common hd
COV_LIMIT := 90
COV_EXCLUSIONS := dv/coverage_exclusions.txt
# The known-failing tests stay out, since a failed run fails the report. Of the hard decoder's tests only the block
# tests at CIRC 64 without macros run, all in one Verilator build, because each other build of its core would add
# minutes of CPU time to every run and reach no line of rtl/hd that this one misses. A test of the macro build would
# also share this build's key, which tells macro builds apart by the top's list only.
hd_coverage_test = $(if $(filter CIRC=64,$($(1)_PARAMS)),$(if $(filter $(HD_ASAP7_LIST),$($(1)_FILES)),,$(1)))
HD_COVERAGE_TESTS = $(foreach t,$(filter hd_top_%,$(TOP_TESTS)),$(call hd_coverage_test,$(t)))
COVERAGE_TESTS = $(filter-out $(KNOWN_FAILING),$(filter-out hd_%,$(TOP_TESTS)) $(HD_COVERAGE_TESTS)) \
  $(filter ldpc_dec%,$(UNIT_TESTS))

# Lint messages are the lint target's business, so here they are printed and do not stop the build. Runs start
# from zero rather than a random state, because Verilator gives $past the current value in the first cycle, which
# would fire the checkers' reset assertions on a random start.
VERILATOR_COV = $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps \
  -Wno-fatal --x-assign unique --x-initial unique -j 2 --build-jobs 2

# one build per testbench top, parameters, macros and memory build, so tests that share these share their C files
cov_key = $($(1)_TOP)$(subst $(space),,$(subst =,,$(addprefix -,$($(1)_PARAMS) $($(1)_DEFINES))))$(if $(filter $(ASAP7_LIST),$($(1)_FILES)),-asap7)
COV_KEYS = $(sort $(foreach t,$(COVERAGE_TESTS),$(call cov_key,$(t))))
cov_first = $(firstword $(foreach t,$(COVERAGE_TESTS),$(if $(filter $(1),$(call cov_key,$(t))),$(t))))

# $(1) build key, $(2) a test of that build
define cov_build_rule
.PHONY: cov-build-$(1)
cov-build-$(1):
	@mkdir -p $(COV_DIR)/$(1)
	@cd $(ROOT) && status=0; $(VERILATOR_COV) --top-module $($(2)_TOP) $(addprefix -G,$($(2)_PARAMS)) \
	  $(addprefix +define+,$($(2)_DEFINES)) $(addprefix -f ,$($(2)_FILES)) $(abspath $($(2)_CSRC)) \
	  -Mdir $(COV_DIR)/$(1) -o sim \
	  > $(COV_DIR)/$(1)/build.log 2>&1 || status=$$$$?; \
	  if [ $$$$status -ne 0 ]; then tail -20 $(COV_DIR)/$(1)/build.log; echo "coverage: build $(1) FAILED"; exit 1; fi
endef

# $(1) test, $(2) seed
define cov_run_rule
.PHONY: cov-run-$(1)-$(2)
cov-run-$(1)-$(2): cov-build-$(call cov_key,$(1))
	@mkdir -p $(COV_DIR)/runs
	@rm -f $(COV_DIR)/runs/$(1)-$(2).dat $(COV_DIR)/runs/$(1)-$(2).log $(COV_DIR)/runs/$(1)-$(2).result
	@cd $(ROOT) && status=0; timeout $(or $($(1)_TIMEOUT),$(SIM_TIMEOUT)) $(COV_DIR)/$(call cov_key,$(1))/sim \
	  $(addprefix +,$($(1)_PLUSARGS)) +seed=$(2) +SEED=$(2) +verilator+seed+$(2) +verilator+rand+reset+0 \
	  +verilator+coverage+file+$(COV_DIR)/runs/$(1)-$(2).dat > $(COV_DIR)/runs/$(1)-$(2).log 2>&1 || status=$$$$?; \
	  tools/judge_test.sh $(1) $(2) $$$$status $(COV_DIR)/runs/$(1)-$(2).log > $(COV_DIR)/runs/$(1)-$(2).result; \
	  cat $(COV_DIR)/runs/$(1)-$(2).result
endef

$(foreach k,$(COV_KEYS),$(eval $(call cov_build_rule,$(k),$(call cov_first,$(k)))))
$(foreach t,$(COVERAGE_TESTS),$(foreach s,$($(t)_SEEDS),$(eval $(call cov_run_rule,$(t),$(s)))))
$(foreach t,$(TOP_TESTS),$(foreach s,$($(t)_SEEDS),$(eval cov-run-$(t)-$(s): top-cases)))

COV_RUNS = $(foreach t,$(COVERAGE_TESTS),$(foreach s,$($(t)_SEEDS),cov-run-$(t)-$(s)))
COV_RESULTS = $(foreach t,$(COVERAGE_TESTS),$(foreach s,$($(t)_SEEDS),$(COV_DIR)/runs/$(t)-$(s).result))

.PHONY: coverage-report
coverage-report: $(COV_RUNS)
	@cd $(ROOT) && data=$$(ls $(COV_RESULTS:.result=.dat) 2>/dev/null); \
	  if [ -z "$$data" ]; then echo "coverage: no run wrote coverage data"; exit 1; fi; \
	  $(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$data > $(COV_DIR)/merge.log 2>&1 \
	    && $(VERILATOR_COVERAGE) --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat >> $(COV_DIR)/merge.log 2>&1 \
	    || { cat $(COV_DIR)/merge.log; echo "coverage: merging FAILED"; exit 1; }; \
	  status=0; $(PYTHON) tools/coverage_report.py --data $(COV_DIR)/merged.dat --info $(COV_DIR)/merged.info \
	    --exclusions $(COV_EXCLUSIONS) --units $(call commas,$(COV_UNITS)) --limit $(COV_LIMIT) \
	    --results $(COV_RESULTS) > $(COV_DIR)/report.txt 2>&1 || status=$$?; \
	  cat $(COV_DIR)/report.txt; exit $$status

# ---------------------------------------------------------------------------------------------------------------------
# formal: SymbiYosys proves each property file in dv/formal, and only a proof of every task passes

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := fifo flow_queue rr_arb flow_alloc read_issue obuf raid flow_seq rebuild_queue hd_frames hd_order \
  hd_commit hd_freeze
# Proofs that fail on a known issue or do not finish. Each keeps its own target, make formal-NAME, but stays out of
# make formal.
FORMAL_OPEN := flow_select
FORMAL_TIMEOUT ?= 1200

# $(1) proof
define formal_rule
.PHONY: formal-$(1)
formal-$(1):
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$(1)_* $(FORMAL_DIR)/$(1).log
	@cd $(ROOT) && status=0; TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) --prefix $(FORMAL_DIR)/$(1) \
	  dv/formal/erf_$(1).sby > $(FORMAL_DIR)/$(1).log 2>&1 || status=$$$$?; \
	  grep -E '\] DONE \(' $(FORMAL_DIR)/$(1).log | sed 's/^SBY *[0-9:]* *//'; \
	  if [ $$$$status -eq 0 ] && grep -q '\] DONE (' $(FORMAL_DIR)/$(1).log \
	    && ! grep '\] DONE (' $(FORMAL_DIR)/$(1).log | grep -qv 'DONE (PASS'; then \
	    echo "formal: $(1) proved"; \
	  else \
	    grep -E 'failed assertion|summary: engine' $(FORMAL_DIR)/$(1).log | sed 's/^SBY *[0-9:]* *//'; \
	    echo "formal: $(1) FAILED (exit $$$$status$$$$( [ $$$$status -eq 124 ] && echo ', time-out'))"; exit 1; \
	  fi
endef

$(foreach p,$(FORMAL_PROOFS) $(FORMAL_OPEN),$(eval $(call formal_rule,$(p))))

FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))

# ---------------------------------------------------------------------------------------------------------------------
# place and route: each unit of PNR_UNITS and PNR_HD_UNITS (syn/config.mk) is synthesized on its own by gatesyn, laid
# out by laypnr under OpenROAD-flow-scripts, read by syn/pnr_report.py, and its routed netlist proved equal to its RTL by
# eqcheck. The hard decoder's units are read from its own file list.

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_DIR := $(BUILD)/pnr
PNR_THREADS ?= 4
PNR_EQ_BUDGET ?= 3600
unit_dir = $(PNR_DIR)/$(1)
pnr_list = $(if $(filter $(1),$(PNR_HD_UNITS)),$(HD_LIST),$(RTL_LIST))
flow_results = $(call unit_dir,$(1))/flow/results/$(PLATFORM)/$(1)/base

# The flow runs in a make of its own, so it must not join this make's job server.
FLOW_MAKE = cd $(call unit_dir,$(1)) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(call unit_dir,$(1))/flow DESIGN_NAME=$(1) \
  SYNTH_NETLIST_FILES=$(call unit_dir,$(1))/synth/netlist.v OPENROAD_EXE=$$$$(command -v $(LAYPNR)) \
  NUM_CORES=$(PNR_THREADS)

# eqcheck refuses inputs in its working folder, so they go one folder below it.
define eq_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(1)'
liberty_files: [$(call commas,$(foreach f,$(WC_LIB_FILES),'$(f)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $(PNR_EQ_BUDGET)
threads: $(PNR_THREADS)
report_json: 'report.json'
endef

# $(1) unit module
define pnr_unit_rules
.PHONY: pnr-synth-$(1) pnr-layout-$(1) pnr-report-$(1) pnr-eq-inputs-$(1) pnr-eq-$(1) pnr-$(1)
pnr-synth-$(1):
	$$(call run_synth,$(call unit_dir,$(1))/synth,$(1),$(call pnr_list,$(1)),$(PNR_PARAMS_$(1)),$(call unit_dir,$(1))/synth/stages)

# A new layout drops the report and proof of the last one, so the table never pairs them with it.
pnr-layout-$(1):
	@rm -rf $(call unit_dir,$(1))/flow $(call unit_dir,$(1))/eq $(call unit_dir,$(1))/report.json \
	  $(call unit_dir,$(1))/report.txt && mkdir -p $(call unit_dir,$(1))/flow
	@echo "pnr: laying out $(1) in $(call unit_dir,$(1))/flow"
	@start=$$$$(date +%s); status=0; $(call FLOW_MAKE,$(1)) > $(call unit_dir,$(1))/layout.log 2>&1 || status=$$$$?; \
	  echo "layout exit $$$$status after $$$$(( $$$$(date +%s) - start )) s" > $(call unit_dir,$(1))/layout.status; \
	  cat $(call unit_dir,$(1))/layout.status

pnr-report-$(1):
	@cd $(ROOT) && status=0; $(PYTHON) syn/pnr_report.py --design $(1) --work $(call unit_dir,$(1))/flow \
	  --status-file $(call unit_dir,$(1))/layout.status > $(call unit_dir,$(1))/report.txt 2>&1 || status=$$$$?; \
	  cat $(call unit_dir,$(1))/report.txt; exit $$$$status

pnr-eq-inputs-$(1):
	@rm -rf $(call unit_dir,$(1))/eq && mkdir -p $(call unit_dir,$(1))/eq/in
	@cp $(call flow_results,$(1))/6_final.v $(call unit_dir,$(1))/eq/in/routed.v
	@cp -r $(call unit_dir,$(1))/synth/stages $(call unit_dir,$(1))/eq/in/stages
	@cd $(ROOT) && $(GATESYN) ref --top $(1) $(addprefix -G ,$(PNR_PARAMS_$(1))) -D ERF_ASAP7_MACROS \
	  $(addprefix --lib ,$(WC_LIB_FILES)) -f $(call pnr_list,$(1)) -o $(call unit_dir,$(1))/eq/in/ref.v \
	  --findings $(call unit_dir,$(1))/eq/findings.txt > $(call unit_dir,$(1))/eq/ref.log 2>&1 \
	  || { tail -5 $(call unit_dir,$(1))/eq/ref.log; echo "pnr: $(1) equivalence FAILED (no reference)"; exit 1; }

# the job file is written as the recipe expands, so the folder must exist before
pnr-eq-$(1): pnr-eq-inputs-$(1)
	$$(file >$(call unit_dir,$(1))/eq/job.yaml,$$(call eq_job,$(1)))
	@cd $(call unit_dir,$(1))/eq && start=$$$$(date +%s); status=0; \
	  $(EQCHECK) --config job.yaml > eq.log 2>&1 || status=$$$$?; \
	  echo "equivalence exit $$$$status after $$$$(( $$$$(date +%s) - start )) s" > eq.status; \
	  tail -3 eq.log; cat eq.status; \
	  if [ $$$$status -eq 0 ]; then echo "pnr: $(1) routed netlist equal to its RTL"; \
	  else echo "pnr: $(1) equivalence FAILED (exit $$$$status)"; exit 1; fi

# The last run's report and proof go first, so a failed synthesis leaves no row of an earlier run in the table.
pnr-$(1):
	@rm -rf $(call unit_dir,$(1))/report.json $(call unit_dir,$(1))/eq $(call unit_dir,$(1))/layout.status
	@$(MAKE) --no-print-directory pnr-synth-$(1)
	@$(MAKE) --no-print-directory pnr-layout-$(1)
	@status=0; $(MAKE) --no-print-directory pnr-report-$(1) || status=1; \
	  $(MAKE) --no-print-directory pnr-eq-$(1) || status=1; exit $$$$status
endef

$(foreach u,$(PNR_UNITS) $(PNR_HD_UNITS),$(eval $(call pnr_unit_rules,$(u))))

# Gate level: the synthesized netlist of erf_top at the layout's parameters runs in Poppy with the platform's RVT cell
# models and the macro models of rtl/asap7, without timing checks. netlist_wrapper.py gives the netlist back the
# parameters that the testbenches set.
GATE_DIR := $(PNR_DIR)/$(TOP)
GATE_PARAMS = CIRC=$(PNR_CIRC) CONTEXTS=$(PNR_CONTEXTS) SOFT_BITS=$(PNR_SOFT_BITS) STRIPE_MAX=$(PNR_STRIPE_MAX)
GATE_CELLS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_CASE := hard_offset_set
GATE_TIMEOUT ?= 1800
GATE_SIM = $(POPPY) sim -nospecify +incdir+rtl/common $(GATE_DIR)/gate/wrapper.v $(GATE_DIR)/gate/netlist.v \
  $(GATE_CELLS) -f $(ASAP7_LIST)

# $(1) run name, $(2) sources and options, $(3) folder and $(4) command if not those of erf_top
define gate_run
@mkdir -p $(or $(3),$(GATE_DIR))/gate
@cd $(ROOT) && status=0; timeout $(GATE_TIMEOUT) $(or $(4),$(GATE_SIM)) $(2) \
	  --status $(or $(3),$(GATE_DIR))/gate/$(1).status > $(or $(3),$(GATE_DIR))/gate/$(1).log 2>&1 || status=$$?; \
	  tools/judge_test.sh gate_$(1) 1 $$status $(or $(3),$(GATE_DIR))/gate/$(1).log \
	    $(or $(3),$(GATE_DIR))/gate/$(1).status > $(or $(3),$(GATE_DIR))/gate/$(1).result; \
	  cat $(or $(3),$(GATE_DIR))/gate/$(1).result; grep -q '^PASS' $(or $(3),$(GATE_DIR))/gate/$(1).result
endef

.PHONY: pnr-synth-top pnr-gate-netlist pnr-gate-reset pnr-gate-test
pnr-synth-top:
	$(call run_synth,$(GATE_DIR)/synth,$(TOP),$(RTL_LIST),$(GATE_PARAMS))

pnr-gate-netlist:
	@rm -rf $(GATE_DIR)/gate && mkdir -p $(GATE_DIR)/gate
	@cd $(ROOT) && $(PYTHON) dv/gate/netlist_wrapper.py --netlist $(GATE_DIR)/synth/netlist.v \
	  --out-netlist $(GATE_DIR)/gate/netlist.v --out-wrapper $(GATE_DIR)/gate/wrapper.v $(GATE_PARAMS)

# from an unknown state through reset, every control output known
pnr-gate-reset:
	$(call gate_run,reset,dv/gate/erf_gate_reset_tb.sv --top erf_gate_reset_tb)

# one top-level test, a hard retry case from job to completion
pnr-gate-test: top-cases
	$(call gate_run,test,-f dv/tb/erf_tb.f $(TOP_CSRC) --top erf_tb_top $(addprefix -G,$(GATE_PARAMS)) --seed 1 \
	  +TEST=case +CASE_DIR=$(TOP_CASES)/$(GATE_CASE))

# Gate level of the hard decoder: the synthesized netlist of erf_hd_top at the layout's CIRC, run in the same way. The
# block test is one model case through the block testbench, and the port checker binds to the wrapper.
HD_GATE_DIR := $(PNR_DIR)/$(HD_TOP)
HD_GATE_PARAMS = CIRC=$(PNR_HD_CIRC)
HD_GATE_CASE := outcomes
HD_GATE_SIM = $(POPPY) sim -nospecify +incdir+rtl/common +incdir+rtl/hd $(HD_GATE_DIR)/gate/wrapper.v \
  $(HD_GATE_DIR)/gate/netlist.v $(GATE_CELLS) -f $(HD_ASAP7_LIST)

.PHONY: pnr-hd-synth-top pnr-hd-gate-netlist pnr-hd-gate-reset pnr-hd-gate-test
pnr-hd-synth-top:
	$(call run_synth,$(HD_GATE_DIR)/synth,$(HD_TOP),$(HD_LIST),$(HD_GATE_PARAMS))

pnr-hd-gate-netlist:
	@rm -rf $(HD_GATE_DIR)/gate && mkdir -p $(HD_GATE_DIR)/gate
	@cd $(ROOT) && $(PYTHON) dv/gate/netlist_wrapper.py --top $(HD_TOP) --netlist $(HD_GATE_DIR)/synth/netlist.v \
	  --out-netlist $(HD_GATE_DIR)/gate/netlist.v --out-wrapper $(HD_GATE_DIR)/gate/wrapper.v $(HD_GATE_PARAMS)

# from an unknown state through reset, every control output known
pnr-hd-gate-reset:
	$(call gate_run,hd_reset,dv/gate/erf_hd_gate_reset_tb.sv --top erf_hd_gate_reset_tb,$(HD_GATE_DIR),$(HD_GATE_SIM))

# one block test, every outcome class with input gaps and output backpressure
pnr-hd-gate-test:
	$(call gate_run,hd_test,-f dv/tb_hd/erf_hd_bench.f $(HD_TB_CSRC) --top erf_hd_tb_top \
	  $(addprefix -G,$(HD_GATE_PARAMS)) --seed 1 +CASE_DIR=dv/tests/cases/hd_$(HD_GATE_CASE) \
	  $(addprefix +,$(HD_GAPPED)),$(HD_GATE_DIR),$(HD_GATE_SIM))

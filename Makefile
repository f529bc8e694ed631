# Collioure-QLDPC build

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build

TOP := cq_top
RTL_LIST := rtl/cq_rtl.f
RTL_REDUCED_LIST := rtl/cq_rtl_reduced.f
BUILDS := shipped reduced
RTL_LIST_shipped := $(RTL_LIST)
RTL_LIST_reduced := $(RTL_REDUCED_LIST)
CHECKER_LIST := rtl/cq_checkers.f
MACRO_LIST := dv/models/macros.f
# Lint reads the macro models where the build tiles the RAM macros
LINT_LISTS_shipped := -F $(RTL_LIST) -F $(MACRO_LIST)
LINT_LISTS_reduced := -F $(RTL_REDUCED_LIST)
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
# The bound checkers get a second lint run per build, because the signals they read would hide
# unused signals of the RTL, and their waivers must not apply to the RTL alone
CHECKER_WAIVERS := rtl/lint/verilator_checkers.vlt
SLANG_OPTIONS := rtl/lint/slang.f
# The proof harnesses and the checkers' FORMAL branches get lint runs of their own, each with
# the files, top and defines of its proof's read_slang line in dv/formal/*.sby. The chain tasks
# differ in their defines, so each has a run, and the processor tasks share one.
FORMAL_WAIVERS := rtl/lint/verilator_formal.vlt
FORMAL_LINT_RUNS := safety flush_local flush clear post_path ingest proc
FORMAL_CHAIN_FILES := -F $(RTL_REDUCED_LIST) rtl/checkers/cq_chain_props_checker.sv \
	rtl/checkers/cq_binds_props.sv dv/formal/cq_formal_stream.sv dv/formal/cq_formal_chain.sv
FORMAL_TOP_safety := cq_formal_chain
FORMAL_DEFINES_safety := -DCQ_FORMAL_POST_OFF
FORMAL_FILES_safety := $(FORMAL_CHAIN_FILES)
FORMAL_TOP_flush_local := cq_formal_chain
FORMAL_DEFINES_flush_local := -DCQ_FORMAL_POST_OFF -DCQ_FORMAL_FAIR -DCQ_FORMAL_LATENCY -DCQ_FORMAL_HELPERS_ASSUMED \
	-DCQ_FORMAL_LOCAL_ONLY
FORMAL_FILES_flush_local := $(FORMAL_CHAIN_FILES)
FORMAL_TOP_flush := cq_formal_chain
FORMAL_DEFINES_flush := -DCQ_FORMAL_POST_OFF -DCQ_FORMAL_FAIR -DCQ_FORMAL_LATENCY -DCQ_FORMAL_HELPERS_ASSUMED \
	-DCQ_FORMAL_LOCAL_ASSUMED
FORMAL_FILES_flush := $(FORMAL_CHAIN_FILES)
FORMAL_TOP_clear := cq_formal_chain
FORMAL_DEFINES_clear := -DCQ_FORMAL_LATENCY -DCQ_FORMAL_CLEAR
FORMAL_FILES_clear := $(FORMAL_CHAIN_FILES)
FORMAL_TOP_post_path := cq_formal_chain
FORMAL_DEFINES_post_path := -DCQ_FORMAL_LATENCY -DCQ_FORMAL_POST_PATH
FORMAL_FILES_post_path := $(FORMAL_CHAIN_FILES)
FORMAL_TOP_ingest := cq_formal_ingest
FORMAL_FILES_ingest := -F $(RTL_REDUCED_LIST) rtl/checkers/cq_ingest_checker.sv \
	rtl/checkers/cq_regs_checker.sv rtl/checkers/cq_cfg_tables_checker.sv \
	rtl/checkers/cq_binds_frontend.sv dv/formal/cq_formal_ingest.sv
FORMAL_TOP_proc := cq_formal_proc
FORMAL_FILES_proc := -F $(RTL_REDUCED_LIST) rtl/checkers/cq_boundary_props_checker.sv \
	rtl/checkers/cq_binds_boundary.sv dv/formal/cq_formal_stream.sv dv/formal/cq_formal_proc.sv
FORMAL_LINT_OPTIONS = -DFORMAL $(FORMAL_DEFINES_$(1)) +incdir+dv/formal $(FORMAL_FILES_$(1))
VERIBLE_RULES := rtl/lint/verible.rules
TB_WAIVERS := dv/tb/cq_tb.vlt
RTL_SOURCES = $(sort $(wildcard rtl/*.sv rtl/checkers/*.sv))

JOBS ?= $(shell nproc)
BUILD_JOBS ?= 3
TESTS ?=
TEST ?=
TEST_TIMEOUT ?= 900
COVERAGE_LIST ?= dv/coverage/coverage.list
LONG_TIMEOUT ?= 1800
MUTANT_UNITS ?= store window_proc result_dma

# Modules that synthesis lint keeps as black boxes, declared by their simulation models
ELAB_BLACKBOXES ?= fakeregfile_32x46
ELAB_LISTS_shipped := $(RTL_LIST) -F $(MACRO_LIST)
ELAB_LISTS_reduced := $(RTL_REDUCED_LIST)

# PDK for synthesis and layout
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYNTH_LIBS := \
	$(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS ?= $(LIB_DIR)/fakeregfile_32x46.lib
SYNTH_BUILD ?= shipped
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC := syn/cq_top.sdc
SYNTH_ENV = export CQ_PRE_PLACEMENT=1 SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_THREADS=$(BUILD_JOBS)

# Layout designs, each with its top module and file list
PNR_CONFIG := syn/config.mk
PNR_DESIGNS := reduced proc full
PNR_DESIGN ?= reduced proc
PNR_TOP_reduced := $(TOP)
PNR_LIST_reduced := $(RTL_REDUCED_LIST)
PNR_TOP_proc := cq_window_proc
PNR_LIST_proc := $(RTL_LIST)
PNR_TOP_full := $(TOP)
PNR_LIST_full := $(RTL_LIST)
# Units that the shipped build keeps apart, so that its routed netlist is proved unit by unit
PNR_UNITS_full := cq_regs cq_cfg_tables cq_ingest cq_chain_seq cq_prior cq_store cq_store_bank \
	cq_window_proc cq_commit cq_obs_frame cq_result_dma
ifneq ($(filter-out $(PNR_DESIGNS),$(PNR_DESIGN)),)
  $(error PNR_DESIGN takes $(PNR_DESIGNS), not '$(filter-out $(PNR_DESIGNS),$(PNR_DESIGN))')
endif

include tools/tools.mk

# Run a step with its own log: $(call step,label,log,command)
define step
	@mkdir -p $(dir $(2))
	@echo "$(1): start"
	@start=$$SECONDS; \
	if ( $(3) ) > $(2) 2>&1; then \
	  echo "$(1): ok ($$((SECONDS - start)) s)"; \
	else \
	  tail -n 60 $(2); echo "$(1): FAILED ($$((SECONDS - start)) s), log in $(2:$(ROOT)/%=%)"; exit 1; \
	fi
endef

.PHONY: all help lint lint-verilator lint-slang lint-formal lint-verible lint-header test test-long accuracy mutants mutants-ci coverage elab formal \
	sim-verilator synth pnr equiv gate tool-versions check-lists clean \
	$(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%) $(FORMAL_LINT_RUNS:%=lint-formal-%) \
	$(BUILDS:%=elab-%) $(PNR_DESIGNS:%=pnr-%) \
	$(PNR_DESIGNS:%=equiv-%)

all: lint test elab

help:
	@echo "make lint          Verilator and slang on both builds, alone and with the checkers,"
	@echo "                   and on the proof harnesses, and Verible on rtl/"
	@echo "make lint-formal   Verilator and slang on each proof's harness with FORMAL defined"
	@echo "make test          every test of dv/tests.list in the simulator (TESTS=a,b for a subset)"
	@echo "make elab          synthesis lint of the shipped and reduced builds"
	@echo "make sim-verilator TEST=name   one test under Verilator"
	@echo "make coverage      line, branch and cover-point coverage under Verilator, over the tests"
	@echo "                   of dv/coverage/coverage.list (COVERAGE_LIST=dv/tests.list for all)"
	@echo "make synth         synthesis at the slow corner, reports in build/synth/"
	@echo "make synth SYNTH_BUILD=reduced   the same for the reduced build"
	@echo "make pnr           synthesis and layout of the reduced build and of one full-size"
	@echo "                   window processor, in build/pnr/reduced/ and build/pnr/proc/"
	@echo "make pnr PNR_DESIGN=proc   one of them (reduced or proc)"
	@echo "make pnr PNR_DESIGN=full   the shipped build, unit by unit in the equivalence checker"
	@echo "make equiv         each routed netlist against its RTL in the equivalence checker"
	@echo "make gate          the synthesized reduced build in one test, started from unknown flops"
	@echo "make lint-verible  style lint of rtl/"
	@echo "make test-long     the long regression of dv/tests_long.list, run in CI as well"
	@echo "make accuracy      fixed-point against floating-point failure rates, hard, post-processor, soft and memory 3, 2,000 experiments"
	@echo "make mutants       every row of dv/mutants/mutants.tsv against its test"
	@echo "make mutants-ci    the rows of the units in MUTANT_UNITS (store, window_proc and result_dma)"
	@echo "make formal        the chain and processor proofs on the reduced build, summary in build/formal/summary.txt"
	@echo "make tool-versions versions of the tools in use"

# File lists must name only files that exist
check-lists:
	@status=0; \
	for list in $(RTL_LIST) $(RTL_REDUCED_LIST) $(CHECKER_LIST) $(MACRO_LIST); do \
	  if [[ ! -f $$list ]]; then echo "lists: $$list is missing"; status=1; continue; fi; \
	  dir=$$(dirname $$list); \
	  for file in $$(sed -e 's://.*$$::' -e 's:#.*$$::' $$list | tr -s ' \t' '\n' | grep -v -e '^[-+]' -e '^$$' || true); do \
	    [[ -f $$dir/$$file ]] || { echo "lists: $$list names $$file, which does not exist"; status=1; }; \
	  done; \
	done; \
	exit $$status

# Lint
lint: lint-verilator lint-slang lint-formal lint-verible lint-header

lint-verilator: $(BUILDS:%=lint-verilator-%)
lint-slang: $(BUILDS:%=lint-slang-%)

$(BUILDS:%=lint-verilator-%): lint-verilator-%: check-lists
	$(call step,lint verilator $*,$(BUILD)/lint/$*/verilator.log,\
	  verilator --lint-only -Wall --top-module $(TOP) $(VERILATOR_WAIVERS) $(LINT_LISTS_$*))
	$(call step,lint verilator $* with checkers,$(BUILD)/lint/$*/verilator_checkers.log,\
	  verilator --lint-only -Wall --top-module $(TOP) $(VERILATOR_WAIVERS) $(CHECKER_WAIVERS) \
	    $(LINT_LISTS_$*) -F $(CHECKER_LIST))

$(BUILDS:%=lint-slang-%): lint-slang-%: check-lists
	$(call step,lint slang $*,$(BUILD)/lint/$*/slang.log,\
	  slang --top $(TOP) -F $(SLANG_OPTIONS) $(LINT_LISTS_$*))
	$(call step,lint slang $* with checkers,$(BUILD)/lint/$*/slang_checkers.log,\
	  slang --top $(TOP) -F $(SLANG_OPTIONS) $(LINT_LISTS_$*) -F $(CHECKER_LIST))

lint-formal: $(FORMAL_LINT_RUNS:%=lint-formal-%)

$(FORMAL_LINT_RUNS:%=lint-formal-%): lint-formal-%: check-lists
	$(call step,lint verilator formal $*,$(BUILD)/lint/formal/$*/verilator.log,\
	  verilator --lint-only -Wall --top-module $(FORMAL_TOP_$*) $(VERILATOR_WAIVERS) $(CHECKER_WAIVERS) \
	    $(FORMAL_WAIVERS) $(call FORMAL_LINT_OPTIONS,$*))
	$(call step,lint slang formal $*,$(BUILD)/lint/formal/$*/slang.log,\
	  slang --top $(FORMAL_TOP_$*) -F $(SLANG_OPTIONS) $(call FORMAL_LINT_OPTIONS,$*))

lint-verible:
	$(call step,lint verible,$(BUILD)/lint/verible.log,\
	  verible-verilog-lint --rules_config $(VERIBLE_RULES) $(RTL_SOURCES))

lint-header:
	$(call step,lint register header,$(BUILD)/lint/header.log,\
	  cc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c sw/cq_regs.h)

# Simulation
test:
	@mkdir -p $(BUILD)/test
	@SIM_TEST="$(SIM_TEST)" JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) \
	  TEST_BUILD=$(BUILD)/test dv/run_tests.sh $(TESTS)

# The long tests build apart. With one shared build, top_post_continuous_long took 450 s,
# against 326 s and 368 s in two runs built apart, and a build takes seconds.
test-long:
	@mkdir -p $(BUILD)/test-long
	@SIM_TEST="$(SIM_TEST)" JOBS=$(JOBS) TEST_TIMEOUT=$(LONG_TIMEOUT) TEST_LIST=$(ROOT)/dv/tests_long.list \
	  TEST_BUILD=$(BUILD)/test-long TEST_LABEL=test-long SHARE_BUILDS=0 dv/run_tests.sh $(TESTS)

# Mutation testing on copies of the RTL
mutants:
	@SIM_TEST="$(SIM_TEST)" MUTANT_JOBS=$(JOBS) dv/scripts/run_mutants.sh

mutants-ci:
	@SIM_TEST="$(SIM_TEST)" MUTANT_JOBS=$(JOBS) dv/scripts/run_mutants.sh $(MUTANT_UNITS)

# Chain proofs on the reduced build
formal:
	@FORMAL_BUILD=$(BUILD)/formal FORMAL_JOBS=$(JOBS) dv/formal/run_formal.sh

# Decoding accuracy of use case 3, hard, with the post-processor, soft and memory 3
accuracy:
	$(call step,accuracy,$(BUILD)/accuracy/accuracy.log,\
	  $(or $(PYTHON),python3) dv/scripts/cq_accuracy.py)
	@cat $(BUILD)/accuracy/accuracy.log

# Line, branch and cover-point coverage under Verilator
coverage: check-lists
	@JOBS=$(JOBS) BUILD_JOBS=$(BUILD_JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON) \
	  COVERAGE_LIST=$(abspath $(COVERAGE_LIST)) COVERAGE_BUILD=$(BUILD)/coverage dv/scripts/run_coverage.sh

sim-verilator:
	@test -n "$(TEST)" || { echo "sim-verilator: give TEST=name"; exit 1; }
	@line=$$(sed -e 's/#.*$$//' dv/tests.list | awk -v name="$(TEST)" '$$1 == name'); \
	test -n "$$line" || { echo "sim-verilator: $(TEST) is not in dv/tests.list"; exit 1; }; \
	set -- $$line; lists=$$2; top=$$3; seed=$$4; shift 4; \
	dir=$(BUILD)/verilator/$(TEST); rm -rf $$dir; mkdir -p $$dir; ln -s $(ROOT)/dv $$dir/dv; \
	files=""; for list in $${lists//,/ }; do files="$$files -F $(ROOT)/$$list"; done; \
	echo "sim-verilator: build $(TEST)"; \
	verilator --binary --timing --assert --build-jobs $(BUILD_JOBS) \
	  --top-module $$top --Mdir $$dir/obj -o sim $(ROOT)/$(TB_WAIVERS) $$files > $$dir/build.log 2>&1 \
	  || { tail -n 40 $$dir/build.log; echo "sim-verilator: build FAILED, log in $$dir/build.log"; exit 1; }; \
	echo "sim-verilator: run $(TEST) with seed $$seed"; \
	(cd $$dir && ./obj/sim +verilator+seed+$$seed "$$@") > $$dir/sim.log 2>&1; status=$$?; \
	tail -n 20 $$dir/sim.log; \
	if [[ $$status -eq 0 ]] && grep -q 'TEST PASSED' $$dir/sim.log && ! grep -q 'TEST FAILED' $$dir/sim.log; then \
	  echo "sim-verilator: $(TEST) passed"; \
	else \
	  echo "sim-verilator: $(TEST) FAILED (exit status $$status), log in $$dir/sim.log"; exit 1; \
	fi

# Synthesis lint
elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%: check-lists
	@rm -rf $(BUILD)/elab/$*
	@mkdir -p $(BUILD)/elab/$*
	$(call step,elab $*,$(BUILD)/elab/$*/step.log,\
	  $(call ELAB_LINT,$(TOP),$(ELAB_LISTS_$*),$(BUILD)/elab/$*))

# Synthesis
synth: check-lists
	@for lib in $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS); do \
	  [[ -f $$lib ]] || { echo "synth: library $$lib not found"; exit 1; }; \
	done
	@rm -rf $(BUILD)/synth
	@mkdir -p $(BUILD)/synth
	$(call step,synth $(SYNTH_BUILD),$(BUILD)/synth/step.log,\
	  $(SYNTH_ENV); $(call SYNTH,$(TOP),$(RTL_LIST_$(SYNTH_BUILD)),$(SDC),$(BUILD)/synth))
	@cat $(BUILD)/synth/summary.rpt

# Layout: synthesis, the stock flow and the report check of each design, then the sign-off
# runs on the new netlists. Both sign-off runs go ahead when one fails, and either fails the step.
pnr: $(PNR_DESIGN:%=pnr-%)
	@status=0; \
	$(MAKE) --no-print-directory equiv PNR_DESIGN="$(PNR_DESIGN)" || status=1; \
	$(if $(filter reduced,$(PNR_DESIGN)),$(MAKE) --no-print-directory gate || status=1, \
	  echo "gate: not run because the reduced build was not laid out in this run"); \
	if [[ $$status -ne 0 ]]; then echo "pnr: sign-off FAILED"; fi; \
	exit $$status

$(PNR_DESIGNS:%=pnr-%): pnr-%: check-lists
	@test -n "$(PNR_EXE)" || { echo "pnr: the router is not installed"; exit 1; }
	@for lib in $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS); do \
	  [[ -f $$lib ]] || { echo "pnr: library $$lib not found"; exit 1; }; \
	done
	@rm -rf $(BUILD)/pnr/$*
	@mkdir -p $(BUILD)/pnr/$*/synth
	$(call step,pnr $* synth,$(BUILD)/pnr/$*/synth/step.log,\
	  $(SYNTH_ENV) SYNTH_STAGES=1 SYNTH_KEEP_MODULES="$(PNR_UNITS_$*)"; \
	  $(call SYNTH,$(PNR_TOP_$*),$(PNR_LIST_$*),$(SDC),$(BUILD)/pnr/$*/synth))
	@grep -E '^(Cell area|Setup slack|Layout estimate)' $(BUILD)/pnr/$*/synth/summary.rpt
	$(call step,pnr $* layout,$(BUILD)/pnr/$*/flow.log,\
	  $(MAKE) -C $(BUILD)/pnr/$* -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(ROOT)/$(PNR_CONFIG) PNR_DESIGN=$* FLOW_HOME=$(FLOW_HOME) \
	    WORK_HOME=$(BUILD)/pnr/$* OPENROAD_EXE=$(PNR_EXE) $(PNR_FLOW_OPTIONS) $(PNR_FLOW_OPTIONS_$*) \
	    SYNTH_NETLIST_FILES=$(BUILD)/pnr/$*/synth/$(PNR_TOP_$*).v \
	    DESIGN_HOME=$(ROOT) NUM_CORES=$(BUILD_JOBS))
	$(call step,pnr $* check,$(BUILD)/pnr/$*/check.log,\
	  $(call PNR_CHECK,$(BUILD)/pnr/$*,$*))
	@cat $(BUILD)/pnr/$*/check.log

# Sign-off of the layouts: each routed netlist against its RTL in the equivalence checker
PNR_NETLIST = $(BUILD)/pnr/$(1)/results/asap7/$(1)/base/6_final.v

equiv: $(PNR_DESIGN:%=equiv-%)
	@test -n "$(PNR_DESIGN)" || { echo "equiv: no layout design is selected"; exit 1; }

$(PNR_DESIGNS:%=equiv-%): equiv-%: check-lists
	$(call step,equiv $*,$(BUILD)/equiv/$*.log,\
	  $(call $(if $(PNR_UNITS_$*),EQUIV_UNITS_RUN,EQUIV_RUN),$(PNR_TOP_$*),$(PNR_LIST_$*),\
	    $(BUILD)/pnr/$*/synth,$(call PNR_NETLIST,$*),$(BUILD)/equiv/$*))
	@grep -E '^equiv: (.*exit status|finding|.*modules proved)' $(BUILD)/equiv/$*.log

# Sign-off of the layouts: the synthesized netlist of the reduced build in one port-level test,
# started with every flop unknown, with the reset checker of dv/gate/ bound to it
GATE_TEST ?= top_reduced_smoke_ports
GATE_LIST := dv/gate/cq_gate_reduced.f
GATE_NETLIST ?= $(BUILD)/pnr/reduced/synth/$(TOP).v

gate:
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, so the test cannot run"; exit 1; }
	@line=$$(sed -e 's/#.*$$//' dv/tests.list | awk -v name="$(GATE_TEST)" '$$1 == name'); \
	test -n "$$line" || { echo "gate: $(GATE_TEST) is not in dv/tests.list"; exit 1; }; \
	set -- $$line; top=$$3; seed=$$4; shift 4; \
	dir=$(BUILD)/gate/$(GATE_TEST); rm -rf $$dir; mkdir -p $$dir; ln -s $(ROOT)/dv $$dir/dv; \
	echo "gate: $(GATE_TEST) on $(GATE_NETLIST:$(ROOT)/%=%) with seed $$seed"; \
	start=$$SECONDS; \
	(cd $$dir && timeout --kill-after=10 $(TEST_TIMEOUT) \
	  $(call GATE_SIM,$(GATE_NETLIST),$(ROOT)/$(GATE_LIST),$$top,$$seed) "$$@") > $$dir/sim.log 2>&1; \
	status=$$?; \
	tail -n 20 $$dir/sim.log; \
	if [[ $$status -eq 0 ]] && grep -q 'TEST PASSED' $$dir/sim.log && ! grep -q 'TEST FAILED' $$dir/sim.log \
	  && grep -q 'gate reset checker: control outputs known' $$dir/sim.log; then \
	  echo "gate: $(GATE_TEST) passed ($$((SECONDS - start)) s)"; \
	else \
	  echo "gate: $(GATE_TEST) FAILED (exit status $$status), log in $$dir/sim.log"; exit 1; \
	fi

tool-versions:
	@$(TOOL_VERSIONS)
	@verilator --version
	@slang --version
	@verible-verilog-lint --version | head -n 1
	@yosys -V
	@sby --version

clean:
	rm -rf $(BUILD)

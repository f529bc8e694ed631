# Tool commands for the Makefile

TOOLS_DIR := $(ROOT)/tools

# Simulator
SIM := poppy sim
SIM_FLAGS := --threads 1 --build-threads 1
SIM_TEST := $(TOOLS_DIR)/sim_test.sh
export SIM SIM_FLAGS

# Synthesis lint: $(call ELAB_LINT,top,file list,output folder)
# The run record is read as well as the exit code, so a run that stops early never passes.
ELAB_LINT = gatesyn --run-record $(3)/elab.run.json lint \
	--top $(1) --rules chip --portable --no-latches --no-three-state --rising-only \
	--clock clk --reset rst_n --lists $(3)/ \
	$(foreach module,$(ELAB_BLACKBOXES),--blackbox $(module)) \
	-F $(2) > $(3)/elab.log 2>&1; \
	status=$$?; cat $(3)/elab.log; \
	$(TOOLS_DIR)/check_record.sh $(3)/elab.run.json $$status

# Synthesis: $(call SYNTH,top,file list,sdc,output folder)
# A constraint that could not be applied is only a warning, so it is refused here.
# The slack of FLOW-040 counts the estimated layout, so it goes into the summary too.
SYNTH = gatesyn $(TOOLS_DIR)/synth.tcl $(1) $(2) $(3) $(4) > $(4)/synth.log 2>&1; \
	status=$$?; tail -n 40 $(4)/synth.log; \
	if grep -n 'SDC-002' $(4)/synth.log; then echo "constraints not applied"; status=1; fi; \
	estimate=$$(grep -m 1 '\[FLOW-04[02]\]' $(4)/synth.log | sed -e 's/^.*] //'); \
	if [ -z "$$estimate" ]; then echo "no timing estimate in the log"; status=1; fi; \
	printf '\nLayout estimate: %s\n' "$$estimate" >> $(4)/summary.rpt; \
	test $$status -eq 0

# Layout report check: $(call PNR_CHECK,flow work folder,design nickname)
# The check runs the router's check_wiring on the final database, then the port delay check
# of check_pnr_ports.sh, and fails when either fails.
PNR_CHECK = PNR_EXE=$(PNR_EXE) $(TOOLS_DIR)/check_pnr.sh $(1) $(2)

# Router, taken by the stock flow in place of its own executable
PNR_EXE := $(shell command -v laypnr)

# Router settings given to the stock flow, for every design and for one design alone.
# Under link_design -hier the kept units keep the ports of their text, as the unit-by-unit
# equivalence check needs, and the final report step puts unit inputs that lost their driver
# back on it.
PNR_FLOW_OPTIONS :=
PNR_FLOW_OPTIONS_full := PRE_SYNTH_TCL=$(TOOLS_DIR)/pnr_keep_modules.tcl \
	PRE_FINAL_REPORT_TCL=$(TOOLS_DIR)/pnr_mend_ports.tcl

# Equivalence checker
EQCHECK := eqcheck

# Version lines of the four tools
TOOL_VERSIONS = for tool in gatesyn laypnr poppy eqcheck; do $$tool --version 2>&1 | head -n 1; done

# Equivalence of a netlist with its RTL: $(call EQUIV_RUN,top,file list,synthesis folder,netlist,work folder)
# The synthesis folder holds the stages of the run that wrote the netlist.
EQCHECK_WALL ?= 1800
# In cq_top the clears come from the register of the reset synchronizer, which finds no partner
# of its own among the free registers of the reference (control-hazard), so the control rule is
# off for that top and pulses on its clock and clears are left to timing.
EQCHECK_CONTROL_RULE_OFF := cq_top
EQUIV_RUN = EQCHECK="$(EQCHECK)" EQCHECK_WALL=$(EQCHECK_WALL) EQCHECK_THREADS=$(BUILD_JOBS) \
	EQCHECK_CONTROL_RULE=$(if $(filter $(1),$(EQCHECK_CONTROL_RULE_OFF)),off,on) \
	SYNTH_LIBS="$(SYNTH_LIBS)" $(TOOLS_DIR)/equiv.sh $(1) $(2) $(3) $(4) $(5)

# Equivalence unit by unit of a netlist whose units were kept apart:
# $(call EQUIV_UNITS_RUN,top,file list,synthesis folder,netlist,work folder)
EQUIV_UNITS_RUN = EQCHECK="$(EQCHECK)" EQCHECK_WALL=$(EQCHECK_WALL) EQCHECK_THREADS=$(BUILD_JOBS) \
	EQCHECK_CONTROL_RULE_OFF="$(EQCHECK_CONTROL_RULE_OFF)" \
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	python3 $(TOOLS_DIR)/equiv_units.py $(1) $(2) $(3) $(4) $(5)

# One test on a netlist with the kit's cell models: $(call GATE_SIM,netlist,file list,top,seed)
GATE_SIM = env FLOW_HOME=$(FLOW_HOME) $(TOOLS_DIR)/gate_sim.sh $(1) $(2) $(3) $(4)

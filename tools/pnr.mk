# Synthesis, layout and equivalence proof of one unit for make pnr
PNR_CORES ?= 2
PNR_EQ_WALL ?= 1800

# Reset input held low at the start of the equivalence proof (empty: any power-up state)
PNR_EQ_RESET ?=

# Parameters of the block's top module (NAME=VALUE), for synthesis and the reference alike
PNR_PARAMS ?=

# File list of the block's RTL, for synthesis and the reference alike
PNR_RTL_F ?= $(RTL_F)

# Modules that stay modules, with the ports of their text, through synthesis and layout. Each instance of
# one is proved against its own RTL, and the top's own logic with them as black boxes
PNR_KEPT_MODULES ?=

# Kept modules whose RTL leaves a value open on some path; their proof lets it take any value
PNR_EQ_OPEN_X ?=

PNR_LIBS := $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)

pnr_work = $(abspath $(BUILD)/pnr/$(1))
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base

# $(1) unit, $(2) its work folder
PNR_SYNTH = gatesyn --top $(1) $(foreach l,$(PNR_LIBS),--lib $(l)) \
  $(foreach c,$(ASAP7_DONT_USE),--dont-use '$(c)') --sdc $(SDC) --same-polarity \
  $(foreach g,$(PNR_PARAMS),-G $(g)) $(foreach m,$(PNR_KEPT_MODULES),--keep $(m)) $(if $(PNR_KEPT_MODULES),--keep-ports) \
  --threads $(PNR_CORES) --stages $(2)/eq/in/stages -o $(2)/$(1).v -f $(PNR_RTL_F)

# Hook before floorplanning; with kept modules it also keeps their ports through every repair, and a
# second hook repairs timing once more after detailed routing
PNR_PRE_FLOORPLAN = $(abspath tools/$(if $(PNR_KEPT_MODULES),pnr_modules.tcl,pnr_ports.tcl))
PNR_POST_ROUTE = $(if $(PNR_KEPT_MODULES),POST_DETAIL_ROUTE_TCL=$(abspath tools/pnr_routed_hold.tcl))

# The flow takes the netlist as it is; -o keeps its own synthesis from running again
PNR_LAYOUT = mkdir -p $(call pnr_results,$(1)) && \
  cp $(2)/$(1).v $(call pnr_results,$(1))/1_2_yosys.v && \
  cp $(SDC) $(call pnr_results,$(1))/1_2_yosys.sdc && \
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath pnr/config.mk) DESIGN_NAME=$(1) WORK_HOME=$(2) \
    SYNTH_NETLIST_FILES=$(2)/$(1).v OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_ARGS) \
    PRE_FLOORPLAN_TCL=$(PNR_PRE_FLOORPLAN) $(PNR_POST_ROUTE) -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc finish

# Rule check of the final layout by PNR_DRC_EXE, in the flow's own settings; run's exit code is lost in
# its tee, so the verdict reads the count file that the check writes last
PNR_DRC = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath pnr/config.mk) DESIGN_NAME=$(1) WORK_HOME=$(2) \
    SYNTH_NETLIST_FILES=$(2)/$(1).v OPENROAD_EXE=$(PNR_DRC_EXE) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_ARGS) \
    RUN_SCRIPT=$(abspath pnr/final_drc.tcl) RUN_LOG_NAME_STEM=6_final_drc run

# Reference from the RTL, the routed netlist beside it, and the job; eqcheck wants its inputs one folder down.
# Kept modules are black boxes of the reference, named by their parameters as synthesis names their variants
PNR_EQ_REF = gatesyn ref --top $(1) $(foreach l,$(ASAP7_MACRO_LIBS),--lib $(l)) $(foreach g,$(PNR_PARAMS),-G $(g)) \
  $(foreach m,$(PNR_KEPT_MODULES),--blackbox $(m)) $(if $(PNR_KEPT_MODULES),--boxes-by-parameters) \
  -o $(2)/eq/in/ref.v --findings $(2)/eq/in/ref.findings -f $(PNR_RTL_F)

PNR_EQ_JOB = cp $(call pnr_results,$(1))/6_final.v $(2)/eq/in/net.v && \
  printf '%s\n' \
    "input_paths:" \
    "  - ['in/ref.v', 'in/ref.v.boxes']" \
    "  - ['in/net.v', 'in/ref.v.boxes']" \
    "verilog_design1_top: '$(1)'" \
    "verilog_design2_top: '$(1)'" \
    "liberty_files: [$(subst $(space),$(comma) ,$(foreach l,$(PNR_LIBS),'$(l)'))]" \
    "mode: replace" \
    "golden_x: free" \
    "coarse_cells: true" \
    "clock: ['clk']" \
    "hints: ['in/stages']" \
    "threads: $(PNR_CORES)" \
    "budget_wall_s: $(PNR_EQ_WALL)" \
    $(if $(PNR_EQ_RESET),"reset: {$(PNR_EQ_RESET): 0}" "reset_cycles: 2") \
    "report_json: report.json" > $(2)/eq/job.yaml

PNR_EQ_FLAT = cd $(2)/eq && eqcheck --config job.yaml

# With kept modules, pnr_units.py writes a reference and a job for each of their instances and one for the top,
# runs them one after the other and passes only if every one is proved
PNR_EQ_UNITS = cp $(call pnr_results,$(1))/6_final.v $(2)/eq/in/net.v && \
  $(PYTHON) tools/pnr_units.py --top $(1) --netlist $(2)/eq/in/net.v --synthesized $(2)/$(1).v --eq $(2)/eq --rtl $(PNR_RTL_F) \
    --keep $(PNR_KEPT_MODULES) --lib $(PNR_LIBS) --macro-lib $(ASAP7_MACRO_LIBS) --threads $(PNR_CORES) \
    --wall $(PNR_EQ_WALL) $(if $(PNR_EQ_RESET),--reset $(PNR_EQ_RESET)) $(if $(PNR_EQ_OPEN_X),--open-x $(PNR_EQ_OPEN_X))

PNR_EQ = $(if $(PNR_KEPT_MODULES),$(PNR_EQ_UNITS),$(PNR_EQ_JOB) && $(PNR_EQ_FLAT))

# Steps that pnr-BLOCK runs. Without synth the block's work folder is kept, so that
# PNR_STEPS="drc eq" checks an existing layout again
PNR_STEPS ?= synth layout drc eq_ref eq
pnr_runs = $(filter $(1),$(PNR_STEPS))

# One step: its log, then its exit code and seconds in status/
pnr_step = begin=$$(date +%s); { $(3); } > $(2)/$(1).log 2>&1; echo "$$? $$(( $$(date +%s) - begin ))" > $(2)/status/$(1)
pnr_passed = test "$$(cut -d' ' -f1 $(2)/status/$(1) 2>/dev/null)" = 0

# A later step runs only where the one before it passed; the verdict line reads whatever is there
pnr-%:
	@$(if $(call pnr_runs,synth),rm -rf $(call pnr_work,$*);) mkdir -p $(call pnr_work,$*)/eq/in $(call pnr_work,$*)/status
	@cd $(call pnr_work,$*)/status && rm -f $(PNR_STEPS)
	@$(if $(call pnr_runs,synth),$(call pnr_step,synth,$(call pnr_work,$*),$(call PNR_SYNTH,$*,$(call pnr_work,$*))),:)
	@$(if $(call pnr_runs,layout),if $(call pnr_passed,synth,$(call pnr_work,$*)); then \
	  $(call pnr_step,layout,$(call pnr_work,$*),$(call PNR_LAYOUT,$*,$(call pnr_work,$*))); fi,:)
	@$(if $(call pnr_runs,drc),if $(call pnr_passed,layout,$(call pnr_work,$*)); then \
	  $(call pnr_step,drc,$(call pnr_work,$*),$(call PNR_DRC,$*,$(call pnr_work,$*))); fi,:)
	@$(if $(call pnr_runs,eq_ref),$(call pnr_step,eq_ref,$(call pnr_work,$*),$(call PNR_EQ_REF,$*,$(call pnr_work,$*))),:)
	@$(if $(call pnr_runs,eq),if $(call pnr_passed,layout,$(call pnr_work,$*)) && $(call pnr_passed,eq_ref,$(call pnr_work,$*)); then \
	  $(call pnr_step,eq,$(call pnr_work,$*),$(call PNR_EQ,$*,$(call pnr_work,$*))); fi,:)
	@$(PYTHON) tools/pnr_result.py $* $(call pnr_work,$*) $(call pnr_results,$*) $(call pnr_work,$*)/reports/asap7/$*/base $(PNR_HOLD_REQUIRED) \
	  > $(call pnr_work,$*)/result.txt; cat $(call pnr_work,$*)/result.txt

# The final DRC check and the equivalence proof again on a block's existing layout, then its verdict
pnr-check-%:
	@test -f $(call pnr_work,$*)/status/layout || { echo "pnr-check-$*: $* has no layout to check"; exit 1; }
	@$(MAKE) --no-print-directory pnr-$* PNR_STEPS="drc eq_ref eq"

comma := ,
space := $(empty) $(empty)

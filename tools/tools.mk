# Commands of the team's simulator, synthesis, router and equivalence tools.
# The rest of the build reaches them only through these variables.

# simulator: a template, {files} {top} {seed} {args} filled in per run
SIM_TEMPLATE := poppy sim {files} --top {top} --seed {seed} {args}
SIM_FILELIST_OPT := -f

# simulator option for a folder that keeps compiled builds, so that runs of one testbench compile it once
SIM_CACHE_OPT := --cache

# synthesis read of the design: latches, loops, undriven and multiply driven nets refused
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches $(foreach f,$(2),--ours $(f)) -f $(3)

# synthesis, timing, layout and equivalence
SYNTH_CMD := gatesyn
PNR_EXE := $(shell command -v laypnr)
EQ_CMD := eqcheck

# synthesis of a top at the slow corner: $(1) top, $(2) file list, $(3) constraints, $(4) netlist, $(5) parameters
SYNTH_RUN = gatesyn --top $(1) $(foreach l,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),--lib $(l)) \
  $(foreach c,$(ASAP7_DONT_USE),--dont-use '$(c)') --sdc $(3) --same-polarity --threads $(JOBS) \
  $(foreach g,$(5),-G $(g)) -o $(4) -f $(2)
# The timing line must say that the clock is met: a missed clock still exits 0, so it fails here
SYNTH_REPORT = grep -E "FLOW-04[0-6]" $(1); \
  grep -q -E "FLOW-040\].* is met with [0-9.]+ ps to spare" $(1) || \
  { echo "synthesis: $(1) has no met clock in its timing line"; exit 1; }

# simulator options for a random register state of the design at time zero: {seed} {module}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}

# Commands of the team's simulator, synthesis, router and equivalence tools.
# The rest of the build reaches them only through these variables.

# simulator: a template, {files} {top} {seed} {args} filled in per run
SIM_TEMPLATE := poppy sim {files} --top {top} --seed {seed} {args}
SIM_FILELIST_OPT := -f

# synthesis read of the design: latches, loops, undriven and multiply driven nets refused
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches $(foreach f,$(2),--ours $(f)) -f $(3)

# synthesis, timing, layout and equivalence
SYNTH_CMD := gatesyn
PNR_EXE := $(shell command -v laypnr)
EQ_CMD := eqcheck

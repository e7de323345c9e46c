# Tsurugi-TPC build and checks
include tools/tools.mk
include syn/asap7.mk
include tools/pnr.mk
include tools/gatesim.mk

SHELL := /bin/bash
BUILD := build
JOBS ?= $(shell nproc)
PYTHON ?= python3

RTL_F := rtl/tsr.f
MACRO_F := dv/macros.f
MACRO_MODELS := $(wildcard dv/macros/*.v)
SDC := syn/tsr.sdc
TOP := tsr_top
DET_RTL_F := rtl/tsr_det.f
DET_TOP := tsr_det_top
RETRY_RTL_F := rtl/tsr_retry.f
RETRY_TOP := tsr_retry_top
SHIPPED_ENGINES := 4 1
SHIPPED_SLOTS := 2 1

# fill the simulator template: files, top, seed, extra arguments
sim = $(subst {args},$(4),$(subst {seed},$(3),$(subst {top},$(2),$(subst {files},$(foreach f,$(1),$(SIM_FILELIST_OPT) $(f)),$(SIM_TEMPLATE)))))

SYNTH_DIR := $(BUILD)/synth

.PHONY: coverage formal accuracy mutants synth all ci lint lint-verilator lint-slang lint-format lint-verible test test-model test-units test-top test-top-verilator test-det test-retry elab clean

all: ci

# CI runs its targets one after another, each runner on every core, so that no time-out depends on
# how many other targets share the machine. A failed target does not stop the ones after it.
CI_TARGETS := lint test elab formal mutants coverage

ci:
	@status=0; for target in $(CI_TARGETS); do \
	  echo "ci: $$target starts"; begin=$$(date +%s); \
	  $(MAKE) --no-print-directory -k $$target; code=$$?; \
	  echo "ci: $$target ends with exit code $$code after $$(( $$(date +%s) - begin )) s"; \
	  test $$code -eq 0 || status=1; \
	done; exit $$status

# Lint: every shipped build through Verilator -Wall and slang, and every file of rtl/ through Verible
RTL_SOURCES := $(sort $(wildcard rtl/*.v rtl/*.vh rtl/sva/*.sv))

lint: lint-verilator lint-slang lint-format lint-verible

lint-verilator:
	@for engines in $(SHIPPED_ENGINES); do \
	  echo "verilator lint, ENGINES=$$engines"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) -f $(MACRO_F) \
	    --top-module $(TOP) -GENGINES=$$engines || exit 1; \
	done
	@echo "verilator lint, $(DET_TOP)"
	@verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(DET_RTL_F) -f $(MACRO_F) --top-module $(DET_TOP)
	@for slots in $(SHIPPED_SLOTS); do \
	  echo "verilator lint, $(RETRY_TOP) SLOTS=$$slots"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(RETRY_RTL_F) -f $(MACRO_F) \
	    --top-module $(RETRY_TOP) -GSLOTS=$$slots || exit 1; \
	done

lint-slang:
	@for engines in $(SHIPPED_ENGINES); do \
	  echo "slang lint, ENGINES=$$engines"; \
	  slang -q -f $(RTL_F) -f $(MACRO_F) --top $(TOP) -G ENGINES=$$engines || exit 1; \
	done
	@echo "slang lint, $(DET_TOP)"
	@slang -q -f $(DET_RTL_F) -f $(MACRO_F) --top $(DET_TOP)
	@for slots in $(SHIPPED_SLOTS); do \
	  echo "slang lint, $(RETRY_TOP) SLOTS=$$slots"; \
	  slang -q -f $(RETRY_RTL_F) -f $(MACRO_F) --top $(RETRY_TOP) -G SLOTS=$$slots || exit 1; \
	done

lint-format:
	@echo "verible format check, $(words $(RTL_SOURCES)) files"
	@status=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify $$file || status=1; \
	done; exit $$status

lint-verible:
	@echo "verible lint, $(words $(RTL_SOURCES)) files"
	@verible-verilog-lint --waiver_files rtl/lint/verible.rules $(RTL_SOURCES)

# Tests: model, unit testbenches, top level in both simulators
SIM_OPTS = --sim-template '$(SIM_TEMPLATE)' --filelist-opt='$(SIM_FILELIST_OPT)' --cache-opt='$(SIM_CACHE_OPT)'

test: test-model test-units test-top test-top-verilator test-det test-retry

test-model:
	$(PYTHON) -m pytest -q dv/model dv/det_model dv/retry_model

test-units:
	$(PYTHON) dv/run_units.py $(SIM_OPTS) --jobs $(JOBS)

test-top:
	$(PYTHON) dv/run_tests.py $(SIM_OPTS) --random-init='$(SIM_RANDOM_INIT)' --jobs $(JOBS)
	$(PYTHON) dv/tests/figures.py

test-det:
	$(PYTHON) dv/det_tests.py $(SIM_OPTS) --random-init='$(SIM_RANDOM_INIT)' --jobs $(JOBS)

test-retry:
	$(PYTHON) dv/retry_tests.py $(SIM_OPTS) --random-init='$(SIM_RANDOM_INIT)' --jobs $(JOBS)

# Errors of each block against its floating-point reference, and the frames decoded after combined retry passes
accuracy:
	$(PYTHON) dv/tests/accuracy.py --sim-template '$(SIM_TEMPLATE)' --filelist-opt='$(SIM_FILELIST_OPT)' --jobs $(JOBS)
	$(PYTHON) dv/tests/det_accuracy.py --sim-template '$(SIM_TEMPLATE)' --filelist-opt='$(SIM_FILELIST_OPT)' --jobs $(JOBS)
	$(PYTHON) dv/tests/retry_accuracy.py --sim-template '$(SIM_TEMPLATE)' --filelist-opt='$(SIM_FILELIST_OPT)' --jobs $(JOBS)
	$(PYTHON) dv/tests/retry_gain.py --jobs $(JOBS)

test-top-verilator:
	$(PYTHON) dv/run_tests.py --verilator --smoke --jobs $(JOBS)

# Deliberate one-line faults on copies of the design, each against its named test
mutants:
	$(PYTHON) dv/mutants/run_mutants.py $(SIM_OPTS) --random-init='$(SIM_RANDOM_INIT)' --jobs $(JOBS)

# Line and branch coverage and the test plan's cover points, in Verilator
coverage:
	$(PYTHON) dv/cover/run_coverage.py --jobs $(JOBS)

# Formal proofs at small sizes
formal:
	$(PYTHON) dv/formal/run_formal.py --jobs $(JOBS)

# Synthesis read of the whole design
elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_CMD,$(TOP),$(MACRO_MODELS),$(RTL_F)) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	@tail -n 3 $(BUILD)/elab/elab.log
	$(call ELAB_CMD,$(DET_TOP),$(MACRO_MODELS),$(DET_RTL_F)) > $(BUILD)/elab/det_elab.log 2>&1 || { cat $(BUILD)/elab/det_elab.log; exit 1; }
	@tail -n 3 $(BUILD)/elab/det_elab.log
	$(call ELAB_CMD,$(RETRY_TOP),$(MACRO_MODELS),$(RETRY_RTL_F)) > $(BUILD)/elab/retry_elab.log 2>&1 || { cat $(BUILD)/elab/retry_elab.log; exit 1; }
	@tail -n 3 $(BUILD)/elab/retry_elab.log

# Synthesis of the decoder, the read detector and the retry engine at 480 MHz, slow corner.
# It fails when a top misses the clock by the synthesis estimate of the layout.
synth:
	@mkdir -p $(SYNTH_DIR)
	$(call SYNTH_RUN,$(TOP),$(RTL_F),$(SDC),$(SYNTH_DIR)/$(TOP).v,ENGINES=4) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/synth.log; exit 1; }
	@$(call SYNTH_REPORT,$(SYNTH_DIR)/synth.log)
	$(call SYNTH_RUN,$(DET_TOP),$(DET_RTL_F),$(SDC),$(SYNTH_DIR)/$(DET_TOP).v,) > $(SYNTH_DIR)/det_synth.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/det_synth.log; exit 1; }
	@$(call SYNTH_REPORT,$(SYNTH_DIR)/det_synth.log)
	$(call SYNTH_RUN,$(RETRY_TOP),$(RETRY_RTL_F),$(SDC),$(SYNTH_DIR)/$(RETRY_TOP).v,SLOTS=2) > $(SYNTH_DIR)/retry_synth.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/retry_synth.log; exit 1; }
	@$(call SYNTH_REPORT,$(SYNTH_DIR)/retry_synth.log)

clean:
	rm -rf $(BUILD)

# Layout of each unit, the engine and the top at 480 MHz, both corners, with the routed netlist proved against the RTL (see pnr/README.rst)
PNR_UNITS ?= tsr_input tsr_apb_regs tsr_status_fifo tsr_scheduler tsr_output tsr_lrb_sorter tsr_front_end \
  tsr_job_queue tsr_alg_lane tsr_frame_store tsr_pattern_syn tsr_soft_out tsr_xsyn_acc tsr_cand_select tsr_word_buf tsr_engine \
  tsr_top

# Hold slack that every routed block must keep at both corners, in ps
PNR_HOLD_REQUIRED := 20

# The final rule check of each layout runs in the open OpenROAD (pnr/README.rst)
PNR_DRC_EXE := $(shell command -v openroad)

# The frame store is laid out at a lower utilization that leaves room for its RAM macros (see pnr/README.rst)
pnr-tsr_frame_store: PNR_FLOW_ARGS := CORE_UTILIZATION=25

# The candidate list of the selector shifts entries from register to register with little logic
# between them, so hold repair needs more buffers there than the default budget allows
pnr-tsr_cand_select: PNR_FLOW_ARGS := PNR_HOLD_BUFFER_PERCENT=100

# Detailed routing took 12 ps of the 30 ps margin from the start input of the pattern syndromes at WC,
# where it drives 61 loads, so its hold is repaired to 40 ps as on the top
pnr-tsr_pattern_syn: PNR_FLOW_ARGS := HOLD_SLACK_MARGIN=40

# The top is laid out with one engine, with room for the frame store's RAM macros, and its hold is
# repaired to 40 ps because its routing took 11 ps of the 30 ps margin of the other blocks. Its final DRC
# check takes smaller windows, because the engine alone peaked at 6 GB on windows of 71 um (see pnr/README.rst)
pnr-tsr_top: PNR_PARAMS := ENGINES=1
pnr-tsr_top: PNR_FLOW_ARGS := CORE_UTILIZATION=30 HOLD_SLACK_MARGIN=40 FINAL_DRC_WINDOW=70

# The read detector's units, a stage and its top, smallest first (see pnr/README.rst)
PNR_DET_UNITS ?= tsr_det_input tsr_det_fifo tsr_det_ring tsr_det_apb_regs tsr_det_output tsr_det_seq \
  tsr_det_equalizer tsr_det_row_det tsr_det_stage tsr_det_top

pnr-tsr_det_%: PNR_RTL_F := $(DET_RTL_F)

# The FIFO is laid out as the job queue, the ring as the raw ring with its eight macros, and the
# stage as stage 2, which also reads the LLRs of the stage before it
pnr-tsr_det_fifo: PNR_PARAMS := WIDTH=346 DEPTH=2 PTR_W=1 COUNT_W=2
pnr-tsr_det_ring: PNR_PARAMS := SLOTS=8 SLOT_W=3 DEPTH=128 ADDR_W=7 WIDTH=64 WR_PORTS=2 RD_PORTS=8
pnr-tsr_det_ring: PNR_FLOW_ARGS := CORE_UTILIZATION=20
pnr-tsr_det_output: PNR_FLOW_ARGS := CORE_UTILIZATION=25

# The sequencer loads about 1,900 registers straight from its inputs, and their hold repair needs
# more buffers than the default budget allows (see pnr/README.rst)
pnr-tsr_det_seq: PNR_FLOW_ARGS := PNR_HOLD_BUFFER_PERCENT=100
pnr-tsr_det_stage: PNR_PARAMS := STAGE=2

# The detector's top is laid out with one stage, set in its own file list, because the full top of
# 460,000 cells is past what the flow and the final DRC check take on the build machine (see pnr/README.rst)
pnr-tsr_det_top: PNR_RTL_F := pnr/tsr_det_one_stage.f

# Its units stay modules through synthesis and layout and are proved one by one, because the proof of
# the flat routed top gave no answer in four runs. As on the decoder's top, hold is repaired to 40 ps,
# because routing took 12 ps of the 30 ps margin at BC, and with kept modules it is repaired once more
# after detailed routing (see pnr/README.rst)
pnr-tsr_det_top: PNR_KEPT_MODULES := tsr_det_apb_regs tsr_det_input tsr_det_ring tsr_det_equalizer tsr_det_stage \
  tsr_det_output tsr_det_seq
pnr-tsr_det_top: PNR_FLOW_ARGS := CORE_UTILIZATION=30 HOLD_SLACK_MARGIN=40 OPENROAD_HIERARCHICAL=1

# The output unit's RTL leaves the LLR word open on some paths, and the proof of its kept module against
# the RTL, which has no inner stages of synthesis to follow, needs that word free to close
pnr-tsr_det_top: PNR_EQ_OPEN_X := tsr_det_output

# The retry engine is laid out whole, with two slots and its nine RAM macros (see pnr/README.rst)
PNR_RETRY_UNITS ?= tsr_retry_top

pnr-tsr_retry_%: PNR_RTL_F := $(RETRY_RTL_F)
pnr-tsr_retry_top: PNR_PARAMS := SLOTS=2

# The nine macros and their halos take about 48,000 um^2 of core. Hold is repaired to 60 ps, because
# routing took 27 to 34 ps of hold from the write data into the macros (see pnr/README.rst)
pnr-tsr_retry_top: PNR_FLOW_ARGS := CORE_UTILIZATION=25 HOLD_SLACK_MARGIN=60

.PHONY: pnr pnr-det pnr-retry
pnr: $(addprefix pnr-,$(PNR_UNITS) $(PNR_DET_UNITS) $(PNR_RETRY_UNITS))
	@cat $(foreach u,$(PNR_UNITS) $(PNR_DET_UNITS) $(PNR_RETRY_UNITS),$(BUILD)/pnr/$(u)/result.txt) > $(BUILD)/pnr/summary.txt
	@passed=$$(grep -c ': PASS' $(BUILD)/pnr/summary.txt); total=$(words $(PNR_UNITS) $(PNR_DET_UNITS) $(PNR_RETRY_UNITS)); \
	  echo "pnr: $$passed passed, $$((total - passed)) failed"; test $$passed -eq $$total

pnr-det: $(addprefix pnr-,$(PNR_DET_UNITS))
	@cat $(foreach u,$(PNR_DET_UNITS),$(BUILD)/pnr/$(u)/result.txt) > $(BUILD)/pnr/det_summary.txt
	@passed=$$(grep -c ': PASS' $(BUILD)/pnr/det_summary.txt); total=$(words $(PNR_DET_UNITS)); \
	  echo "pnr-det: $$passed passed, $$((total - passed)) failed"; test $$passed -eq $$total

pnr-retry: $(addprefix pnr-,$(PNR_RETRY_UNITS))
	@cat $(foreach u,$(PNR_RETRY_UNITS),$(BUILD)/pnr/$(u)/result.txt) > $(BUILD)/pnr/retry_summary.txt
	@passed=$$(grep -c ': PASS' $(BUILD)/pnr/retry_summary.txt); total=$(words $(PNR_RETRY_UNITS)); \
	  echo "pnr-retry: $$passed passed, $$((total - passed)) failed"; test $$passed -eq $$total

# Gate-level simulation of the synthesized netlists: reset from X and five top-level cases of the
# decoder, reset from X and one page of the read detector, reset from X and nine cases of the retry
# engine (see dv/gate)
GATESIM_DIR := $(BUILD)/gatesim
GATESIM_NETLIST ?= $(SYNTH_DIR)/$(TOP).v
GATESIM_CASES ?= p4_n63_r7 p5_n63_r5 p3_back_to_back_dr2 p3_bypass p3_abort_load
GATESIM_DET_NETLIST ?= $(SYNTH_DIR)/$(DET_TOP).v
GATESIM_DET_CASES ?= det_h63
GATESIM_RETRY_NETLIST ?= $(SYNTH_DIR)/$(RETRY_TOP).v
GATESIM_RETRY_CASES ?= retry_combine_readout retry_dr12_during_page retry_err_early_tlast retry_cells_24576 \
  retry_two_slots retry_random_s2_a retry_reset_pass retry_err_status_full retry_abort_forgive_meet
SYNTH_SOURCES := $(shell grep '^rtl/' $(RTL_F)) $(wildcard rtl/*.vh) $(SDC)
DET_SYNTH_SOURCES := $(shell grep '^rtl/' $(DET_RTL_F)) $(wildcard rtl/*.vh) $(SDC)
RETRY_SYNTH_SOURCES := $(shell grep '^rtl/' $(RETRY_RTL_F)) $(wildcard rtl/*.vh) $(SDC)

$(GATESIM_NETLIST): $(SYNTH_SOURCES)
	@mkdir -p $(@D)
	$(call SYNTH_RUN,$(TOP),$(RTL_F),$(SDC),$@,ENGINES=4) > $(@D)/synth.log 2>&1 || { tail -n 30 $(@D)/synth.log; rm -f $@; exit 1; }

$(GATESIM_DET_NETLIST): $(DET_SYNTH_SOURCES)
	@mkdir -p $(@D)
	$(call SYNTH_RUN,$(DET_TOP),$(DET_RTL_F),$(SDC),$@,) > $(@D)/det_synth.log 2>&1 || { tail -n 30 $(@D)/det_synth.log; rm -f $@; exit 1; }

$(GATESIM_RETRY_NETLIST): $(RETRY_SYNTH_SOURCES)
	@mkdir -p $(@D)
	$(call SYNTH_RUN,$(RETRY_TOP),$(RETRY_RTL_F),$(SDC),$@,SLOTS=2) > $(@D)/retry_synth.log 2>&1 || { tail -n 30 $(@D)/retry_synth.log; rm -f $@; exit 1; }

# A synthesis failure leaves no netlist, and the runner then fails every run of that block.
.PHONY: gatesim
gatesim:
	-@$(MAKE) --no-print-directory -k $(GATESIM_NETLIST) $(GATESIM_DET_NETLIST) $(GATESIM_RETRY_NETLIST)
	@$(PYTHON) dv/gate/run_gatesim.py --netlist $(GATESIM_NETLIST) --det-netlist $(GATESIM_DET_NETLIST) \
	  --retry-netlist $(GATESIM_RETRY_NETLIST) --cell-models '$(GATESIM_CELL_MODELS)' \
	  --build-template '$(GATESIM_BUILD_TEMPLATE)' --sim-template '$(GATESIM_SIM_TEMPLATE)' \
	  --filelist-opt='$(SIM_FILELIST_OPT)' --build-dir $(GATESIM_DIR) $(GATESIM_CASES) $(GATESIM_DET_CASES) \
	  $(GATESIM_RETRY_CASES)

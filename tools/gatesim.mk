# Gate-level simulation with poppy: zero-delay cells from unknown state

# Behavioural models of the RVT cells that synthesis maps to, and the empty physical-only cells
GATESIM_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_CELL_MODELS := $(sort $(wildcard $(GATESIM_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATESIM_CELL_DIR)/empty.v

# The cells' specify blocks are left out, so their flops sample on the clock edge without delays.
# The netlist and testbenches carry no timescale of their own, unlike the cell models.
GATESIM_BUILD_TEMPLATE := poppy sim --lint-only -nospecify --timescale 1ns/1ps {files} --top {top}
GATESIM_SIM_TEMPLATE := poppy sim -nospecify --timescale 1ns/1ps {files} --top {top} --seed {seed} {args}

# The production netlist runs smoke in under a minute, so it is taken rather than a smaller build.
# For the 16-lane build, set GATE_DEFINES to BCR_LANES=16 and GATE_TESTS to dv/top_l16/tests.txt.
GATE_DEFINES :=
GATE_TESTS := dv/top/tests.txt
GATE_TEST := smoke
GATE_SUFFIX := _gl
GATE_OUT := build/gate

# functional cell models of the platform, regular threshold, and its empty models of the physical
# cells
ASAP7_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(ASAP7_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v) $(ASAP7_MODEL_DIR)/empty.v

GATE_NETLIST ?= $(GATE_OUT)/netlist.v
GATE_RUN ?= $(GATE_OUT)/$(GATE_TEST)

# more plusargs for the testbench, such as +max_errors=N
GATE_ARGS ?=

# Bursa-EQ: the build of make synth-eq, and the same test layout. For the 16-lane build, set
# GATE_EQ_DEFINES to BCR_LANES=16 and GATE_EQ_TESTS to dv/eq/top_l16/tests.txt.
GATE_EQ_DEFINES :=
GATE_EQ_TESTS := dv/eq/top/tests.txt
GATE_EQ_TEST := smoke
GATE_EQ_OUT := build/gate_eq

GATE_EQ_NETLIST ?= $(GATE_EQ_OUT)/netlist.v
GATE_EQ_RUN ?= $(GATE_EQ_OUT)/$(GATE_EQ_TEST)

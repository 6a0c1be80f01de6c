# ============================================================================
# tools.mk : simulation, synthesis, layout and equivalence commands
# ============================================================================
# The Makefile reaches the team's tools only through these variables, and
# passes the simulator templates on to the scripts in dv/ and scripts/.

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# Templates filled in by dv/run_tests.py and the Makefile: {flist} {top}
# {seed} {defines} {plusargs}. Parameters reach the testbench as +define+
# macros. The Makefile replaces vl_top in SIM_RANDOM_INIT by the unit under
# test of each unit testbench.
SIM_TEMPLATE     = poppy sim -f {flist} --top {top} --seed {seed} {defines} {plusargs}
SIM_RANDOM_INIT  = --two-state=random:{seed} --two-state-module vl_top
SIM_DEFINE       = +define+{name}={value}

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# The chip rules refuse latches, combinational loops and undriven or multiply
# driven nets. Without them the reader only parses. The macro models are
# trusted and not judged.
ELAB_CMD         = gatesyn lint --top vl_top --rules chip --no-latches \
                   $(foreach model,$(MODEL_FILES),--ours $(model)) -f

# ----------------------------------------------------------------------------
# Synthesis at the slow corner
# ----------------------------------------------------------------------------
SYNTH_CMD        = gatesyn tools/synth.tcl

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# The netlist GLS_NETLIST runs in four states, every flop starting at X, with
# the platform's RVT cell models. Specify blocks are left out, so no cell
# delay and no timing check is simulated. empty.v gives the physical-only
# cells.
GLS_CELL_DIR     = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS  = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_SIM_OPTIONS  = -nospecify --timescale 1ns/1ps \
                   $(foreach model,$(GLS_CELL_MODELS),-v $(model)) $(abspath $(GLS_NETLIST))
GLS_SIM_TEMPLATE = $(SIM_TEMPLATE) $(GLS_SIM_OPTIONS)
XSTART_SIM       = poppy sim $(GLS_SIM_OPTIONS) -f dv/gate/vl_xstart_tb.f --top vl_xstart_tb --seed 1

# ----------------------------------------------------------------------------
# Layout and equivalence of one unit
# ----------------------------------------------------------------------------
# Arguments: OUT UNIT SIZE THREADS [NAME=VALUE ...]
PNR_UNIT_CMD     = bash tools/pnr_unit.sh

# Team tool commands. Every command, option and message of the simulator,
# the synthesis tool, the router and the equivalence checker lives here.

# Simulator: $(call sim_run,FILELIST,TOP,SEED,EXTRA)
SIM_BIN := poppy
sim_run = $(SIM_BIN) sim --timescale 1ns/1ps -f $(1) --top $(2) --seed $(3) $(4)

# Simulator from random initial register state: $(call sim_run_rand,FILELIST,TOP,SEED,DUT,EXTRA)
sim_run_rand = $(SIM_BIN) sim --timescale 1ns/1ps -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# Synthesis tool read-through: $(call elab_run,FILELIST,TOP,LOG)
ELAB_BIN := gatesyn
elab_run = $(ELAB_BIN) lint --top $(2) --rules chip --no-latches -f $(1) > $(3) 2>&1

# Synthesis: $(call synth_run,FILELIST,TOP,SDC,OUTDIR)
synth_run = tools/synth.sh $(1) $(2) $(3) $(4)

TOOL_VERSIONS = $(SIM_BIN) --version; $(ELAB_BIN) --version; $(PNR_BIN) -version; $(EQ_BIN) --version

# Layout: synthesis, then the OpenROAD flow scripts on the router.
# $(call pnr_run,TOP,CONFIG,WORK_DIR)
PNR_BIN := laypnr
PNR_CORES ?= 6
pnr_run = PNR_BIN=$(PNR_BIN) NUM_CORES=$(PNR_CORES) tools/pnr.sh $(1) $(2) $(3)
PNR_TOOL_FILES := tools/pnr.sh tools/synth.sh tools/synth.tcl

# Equivalence of the routed netlist to the RTL: $(call equiv_run,TOP,WORK_DIR)
EQ_BIN := eqcheck
equiv_run = NUM_CORES=$(PNR_CORES) tools/eqcheck.sh $(1) $(2)
EQ_TOOL_FILES := tools/eqcheck.sh

# Gate-level simulation of a netlist on cell models, zero delay with paths
# and timing checks off: $(call gate_sim_run,FILELIST,NETLIST,CELLS,TOP,SEED,EXTRA)
gate_sim_run = $(SIM_BIN) sim --timescale 1ns/1ps -nospecify -f $(1) $(2) $(addprefix -v ,$(3)) --top $(4) --seed $(5) $(6)

# Tool commands of the flow

# Simulation of one test: FILES.f TOP TEST SEED WORKDIR
SIM_RUN := tools/sim_run.sh

# Elaboration check for synthesis of a top: $(call ELAB,TOP)
ELAB = gatesyn lint --top $(1) --rules chip --no-latches
ELAB_MODELS := $(addprefix --ours ,$(wildcard dv/ram_models/*.sv))

# Full-size synthesis at the slow corner: OUTDIR [TOP FILE_LIST]
SYNTH := bash tools/synth.sh

# Equivalence of the synthesized or a given netlist against the RTL
EQUIV := bash tools/equiv.sh

# Place and route of a netlist: NETLIST OUTDIR
PNR := bash tools/pnr.sh

# One test of the top-level testbench on a netlist, as SIM_RUN plus START NETLIST
GATE_RUN := tools/gate_run.sh

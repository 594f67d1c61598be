# Tool commands, included by the Makefile

# Simulation
SIM ?= poppy sim
SIM_RANDINIT = --two-state=random:{SEED} --two-state-module {MODULE}

# Structural checks on the elaborated design
ELAB = gatesyn lint --rules chip --no-latches

# Synthesis at the slow corner
SYNTH = gatesyn tools/synth.tcl
SYNTH_SUMMARY = tools/synth_summary.sh

export SIM SIM_RANDINIT

# Build check without running, for mutants
SIM_ELAB ?= poppy elab
export SIM_ELAB

# Fail early when a tool is missing
.PHONY: check-tools
check-tools:
	@for tool in poppy gatesyn; do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done

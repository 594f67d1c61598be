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

# Layout on the stock flow, its pass criteria, equivalence and gate-level simulation
PNR_FLOW = tools/pnr_flow.sh
PNR_CHECK = tools/pnr_check.sh
EQUIV = tools/equiv.sh
GLS = tools/gls.sh

# Fail early when a tool is missing
.PHONY: check-tools
check-tools:
	@for tool in poppy gatesyn; do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done

.PHONY: check-pnr-tools
check-pnr-tools:
	@for tool in gatesyn laypnr eqcheck poppy; do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@[ -f "$$FLOW_HOME/Makefile" ] || { echo "FLOW_HOME does not name the flow scripts"; exit 1; }

# Otley-DC build and check targets

include tools/tools.mk

BUILD_DIR ?= build
BUILDS := default minimal $(patsubst rtl/odc_%.f,%,$(wildcard rtl/odc_no_*.f))
JOBS ?= $(shell dv/cores.sh)

.PHONY: all ci lint test coverage elab formal mutants synth pnr gls clean

all: ci

# The targets side by side, sharing JOBS job slots, the longest first; each
# target's log in $(BUILD_DIR)/ci and a verdict line per target
CI_TARGETS ?= test coverage formal mutants lint elab

ci: check-tools
	@JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR) MAKE="$(MAKE)" dv/run_ci.sh $(CI_TARGETS)

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "== lint $* (verilator)"
	verilator --lint-only -Wall --top-module odc_top dv/lint/waivers.vlt -f rtl/odc_$*.f
	@echo "== lint $* (slang)"
	slang --quiet --top odc_top -f rtl/odc_$*.f

# The wall-clock time-out of a test entry only ends a run that hangs outside
# simulated time; every testbench stops a hang in simulated time with its own
# cycle watchdog, which fails the test. line_jitter_def took 1,551 s on one
# core of a loaded two-core run, so 1,800 s left too little for slower cores.
test:
	JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR)/test TEST_TIMEOUT=3600 dv/run_tests.sh dv/tests.list

coverage:
	JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR)/coverage TEST_TIMEOUT=3600 dv/coverage/run_coverage.sh dv/tests.list

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "== elaboration checks $*"
	$(ELAB) --top odc_top -f rtl/odc_$*.f

formal:
	JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR)/formal dv/run_formal.sh

mutants:
	JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR)/mutants dv/mutants/run_mutants.sh dv/mutants/mutants.tsv

synth: synth-default synth-minimal

synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	$(SYNTH) $* rtl/odc_$*.f syn/odc.sdc $(BUILD_DIR)/synth/$* flat > $(BUILD_DIR)/synth/$*/flat.log 2>&1
	$(SYNTH) $* rtl/odc_$*.f syn/odc.sdc $(BUILD_DIR)/synth/$* units > $(BUILD_DIR)/synth/$*/units.log 2>&1
	$(SYNTH_SUMMARY) $(BUILD_DIR)/synth/$*

# Layout, equivalence and gate-level simulation of both builds (release only, not in CI)
PNR_DIR = $(BUILD_DIR)/pnr
GLS_TESTS = host_reset_values host_random_dg frame_main_path

.NOTPARALLEL: pnr gls
pnr: pnr-default pnr-minimal gls

layout-synth-%: check-pnr-tools
	@mkdir -p $(PNR_DIR)/$*/synth
	@echo "== synthesis of $* for the layout"
	$(SYNTH) $* rtl/odc_$*.f syn/odc.sdc $(PNR_DIR)/$*/synth layout > $(PNR_DIR)/$*/synth/layout.log 2>&1
	@grep -E '^(cells|registers|worst slack)' $(PNR_DIR)/$*/synth/results_layout.txt

pnr-%: layout-synth-%
	@echo "== layout of $*"
	$(PNR_FLOW) $* $(PNR_DIR)/$*/synth/odc_top_$*_layout.v $(PNR_DIR)/$* syn/config.mk syn/odc_signoff.tcl
	$(PNR_CHECK) $* $(PNR_DIR)/$*
	@echo "== equivalence of the routed $* netlist"
	$(EQUIV) $* rtl/odc_$*.f $(PNR_DIR)/$*/flow/results/asap7/odc_$*/base/6_final.v $(PNR_DIR)/$*/synth/stages \
	  $(PNR_DIR)/$*/equiv

gls: gls-default gls-minimal

gls-%: layout-synth-%
	@echo "== gate-level simulation of the synthesized $* netlist"
	$(GLS) $* $(PNR_DIR)/$*/synth/odc_top_$*_layout.v $(BUILD_DIR)/gls/$* $(GLS_TESTS)

clean:
	rm -rf $(BUILD_DIR)

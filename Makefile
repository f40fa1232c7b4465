# Eutin-UAM receiver build, lint, elaboration and tests.

TOP        := eu_uam_rx
RTL_F      := rtl/eu_uam_rx.f
SIM_F      := rtl/macros/macros.f
BUILD      := build
PYTHON     ?= python3
TEST_JOBS  ?= $(shell nproc)
# CFG_SIZE=reduced builds the package's reduced configuration, as syn/config.mk does.
export CFG_SIZE ?= full
CFG_DEFINE := $(if $(filter reduced,$(CFG_SIZE)),-DEU_CFG_REDUCED)

.PHONY: coverage formal all ci regress lint lint-verilator lint-slang lint-format lint-verible elab test mutants mutants-draw synth pnr sweep doppler doppler-refine fft-sweep top-long top-doppler top-refine-worst clean

all: ci

ci:
	bash scripts/ci.sh

# Everything CI leaves out as well: the tests and seeds of dv/regress_only.txt and the long benches.
regress:
	bash scripts/regress.sh

# LINT
lint: lint-verilator lint-slang lint-format lint-verible

lint-verilator:
	verilator --lint-only -Wall $(CFG_DEFINE) --top-module $(TOP) rtl/lint_waivers.vlt $(wildcard rtl/*/lint_waivers.vlt) -F $(RTL_F) -F $(SIM_F)

lint-slang:
	slang $(CFG_DEFINE) --top $(TOP) -F $(RTL_F) -F $(SIM_F) --error-limit=50

# Every RTL and testbench file must equal verible-verilog-format's output.
SV_FILES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

lint-format:
	@status=0; for file in $(SV_FILES); do \
	  verible-verilog-format --flagfile=scripts/verible_format.flags --verify $$file >/dev/null 2>&1 \
	    || { echo "not in verible format: $$file"; status=1; }; \
	done; exit $$status

lint-verible:
	verible-verilog-lint --rules_config=rtl/verible_lint.rules $(shell find rtl -name '*.sv' | sort)

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	$(PYTHON) syn/check_elab.py $(BUILD)/elab/yosys.log

# TESTS
test:
	$(PYTHON) dv/run_tests.py -j $(TEST_JOBS)

# COVERAGE
coverage:
	$(PYTHON) dv/run_tests.py --coverage -j $(TEST_JOBS); status=$$?; \
	$(PYTHON) dv/coverage/report.py && exit $$status

# FORMAL
formal:
	$(PYTHON) dv/formal/run_formal.py

# MUTANTS
mutants:
	$(PYTHON) scripts/mutants.py run

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

# LONG SWEEPS (outside CI)
SWEEP_JOBS ?= 2

sweep:
	$(PYTHON) dv/model/sweep.py -j $(SWEEP_JOBS) && $(PYTHON) dv/top/sweep/run.py -j $(SWEEP_JOBS)

doppler:
	$(PYTHON) dv/model/doppler_trials.py

doppler-refine:
	$(PYTHON) dv/unit/doppler_refine/sweep.py

fft-sweep:
	$(PYTHON) dv/unit/fft_common/sweep.py 6

top-long:
	$(PYTHON) dv/top/long/run.py

top-doppler:
	$(PYTHON) dv/top/dop_scale/long/run.py

top-refine-worst:
	$(PYTHON) dv/top/refine_worst/run.py

# SYNTHESIS AND LAYOUT (outside CI)
# DESIGN alone names one unit to lay out.
PNR_UNITS  ?= $(or $(DESIGN),eu_ring_wr)

# The block is synthesized by parts, SYNTH_JOBS units at a time, and timed as one netlist.
SYNTH_JOBS ?= 2

synth:
	SYNTH_JOBS=$(SYNTH_JOBS) bash syn/run_flow.sh synth

pnr:
	set -e; for unit in $(PNR_UNITS); do DESIGN=$$unit bash syn/run_flow.sh route; done

# GATE-LEVEL RUNS (outside CI)
# GATE_UNIT_FLOW holds the FLOW_WORK folders of the full-size unit runs, searched in order, and
# GATE_BLOCK_FLOW the one of the reduced block. A missing netlist fails the target.
GATE_UNIT_FLOW  ?= /tmp/eu_uam_rx_flow
GATE_BLOCK_FLOW ?=

.PHONY: gates
gates:
	$(PYTHON) dv/gate/run.py $(foreach dir,$(GATE_UNIT_FLOW),--unit-flow $(dir)) \
	  --block-flow "$(GATE_BLOCK_FLOW)" --block-define EU_CFG_REDUCED --build-dir $(BUILD)/gates; \
	status=$$?; \
	$(PYTHON) dv/gate/top.py --block-flow "$(GATE_BLOCK_FLOW)" -D EU_CFG_REDUCED \
	  --build-dir $(BUILD)/gates_top || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)

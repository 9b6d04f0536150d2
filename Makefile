# Rabat-TDC build and test

TOP ?= rbt_top
FILELIST ?= rtl/rbt_top.f
BUILD_DIR ?= build
TESTS ?= .
JOBS ?= $(shell nproc)

# Simulator, synthesis and equivalence commands
include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang test elab synth gate-check mutants coverage formal clean

all: lint test elab

lint: lint-verilator lint-slang

# Lint every shipped build, waivers with reasons in rtl/lint.vlt
lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -F $(FILELIST) -F dv/models/models.f

lint-slang:
	slang --top $(TOP) -F $(FILELIST) -F dv/models/models.f

# Run the unit and top-level tests from dv/lists
test:
	SIM_TEST=$(SIM_TEST) BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/run_tests.sh '$(TESTS)'

# Read the whole design and refuse latches, loops, undriven and multiply driven nets
elab:
	$(ELAB)

# Synthesize the whole design at both clocks on the slow corner
synth:
	$(SYNTH)

# Synthesize the FIFO and a triplicated register, then upset every copy in the netlists
gate-check:
	BUILD_DIR=$(BUILD_DIR)/gatecheck dv/gate/run_gate_check.sh

# Run the SymbiYosys proofs of formal/ at their small sizes
formal:
	JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR) formal/run.sh

# Measure RTL line and branch coverage of the listed tests in Verilator
coverage:
	JOBS=$(JOBS) COVERAGE_DIR=$(BUILD_DIR)/coverage dv/coverage/run_coverage.sh '$(TESTS)'

# Run the deliberate test bugs of dv/mutants/mutants.tsv
mutants:
	SIM_TEST=$(SIM_TEST) BUILD_DIR=$(BUILD_DIR) dv/mutants/run_mutants.sh

clean:
	rm -rf $(BUILD_DIR)

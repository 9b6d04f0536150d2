# Rabat-TDC build and test

TOP ?= rbt_top
FILELIST ?= rtl/rbt_top.f
BUILD_DIR ?= build
TESTS ?= .
JOBS ?= $(shell nproc)
NUM_CORES ?= 3
PNR_JOBS ?= 2
# Start the whole group, the largest layout, first
PNR_UNITS ?= rbt_group rbt_reset_ctrl rbt_time_base rbt_group_inputs rbt_capture_group \
	rbt_derandomizer rbt_calib rbt_walk rbt_l1_buffer rbt_match_engine rbt_trigger_unit \
	rbt_event_builder rbt_readout rbt_throttle rbt_regs

# Simulator, synthesis and equivalence commands
include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang lint-format test regress elab synth pnr gate-check equiv netlist-test mutants coverage formal clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

# Lint every shipped build, waivers with reasons in rtl/lint.vlt
lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -F $(FILELIST) -F dv/models/models.f

lint-slang:
	slang --top $(TOP) -F $(FILELIST) -F dv/models/models.f

# Check that the RTL keeps Verible's default format
lint-format:
	verible-verilog-format --verify --inplace $(wildcard rtl/*.sv rtl/*.svh)

# Run the unit and top-level tests of dv/lists, in CI's form or the whole suite at full length
test:
	SUITE=ci SIM_TEST=$(SIM_TEST) BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/run_tests.sh '$(TESTS)'

regress:
	SUITE=regress SIM_TEST=$(SIM_TEST) BUILD_DIR=$(BUILD_DIR)/regress JOBS=$(JOBS) \
	  dv/run_tests.sh '$(TESTS)'

# Read the whole design and refuse latches, loops, undriven and multiply driven nets
elab:
	$(ELAB)

# Synthesize the whole design at both clocks on the slow corner
synth:
	$(SYNTH)

# Lay out every unit and the whole group at both corners from syn/pnr and print the sign-off table
pnr:
	$(PNR)

# Count the triplicated copies in the routed netlists of PNR_DIR, and upset each copy of every
# triplicated register in the unit netlists and in the FIFO; the group's netlist is counted only
PNR_DIR ?= $(BUILD_DIR)/pnr
gate-check:
	BUILD_DIR=$(BUILD_DIR)/gatecheck PNR_DIR=$(PNR_DIR) dv/gate/run_gate_check.sh

# Prove one unit's netlist equal to its RTL: make equiv UNIT=rbt_readout [NETLIST=file]
equiv:
	@test -n "$(UNIT)" || { echo "equiv: name the unit, UNIT=module"; exit 1; }
	$(EQUIV)

# Run one top-level scenario with group 0 and the shared units as netlists, from X
SCENARIO ?= target_rated
EVENTS ?= 100
netlist-test:
	$(NETLIST_TEST)

# Run the SymbiYosys proofs of formal/ at their small sizes
formal:
	FORMAL_JOBS=$(JOBS) BUILD_DIR=$(BUILD_DIR) formal/run.sh

# Measure RTL line and branch coverage of the listed tests in Verilator
coverage:
	JOBS=$(JOBS) COVERAGE_DIR=$(BUILD_DIR)/coverage dv/coverage/run_coverage.sh '$(TESTS)'

# Run the deliberate test bugs of dv/mutants/mutants.tsv
mutants:
	SIM_TEST=$(SIM_TEST) BUILD_DIR=$(BUILD_DIR) dv/mutants/run_mutants.sh

clean:
	rm -rf $(BUILD_DIR)

# Commands of the simulator, synthesis and equivalence tools
#
# Poppy simulates, gatesyn elaborates and synthesizes, eqcheck proves netlists. See
# tools/README.rst.

SIM_TEST := tools/run-test.sh

# Elaboration check of the shipped build; macro models are trusted black boxes
ELAB = tools/elab.sh $(TOP) $(FILELIST) $(BUILD_DIR)/elab

SYNTH = tools/synth.sh $(TOP) $(FILELIST) $(BUILD_DIR)/synth

# Equivalence of one unit's netlist with its RTL; without NETLIST the unit's own synthesis
EQUIV = tools/equiv.sh $(UNIT) '$(NETLIST)' $(BUILD_DIR)/equiv/$(UNIT)

# One top-level scenario with group 0 and the shared units as synthesized netlists
NETLIST_TEST = tools/netlist-test.sh $(BUILD_DIR)/netlist-test $(SCENARIO) $(EVENTS)

# Layout of each unit: gatesyn netlist, then laypnr under the stock flow
PNR = NUM_CORES=$(NUM_CORES) PNR_JOBS=$(PNR_JOBS) tools/pnr.sh $(BUILD_DIR) $(PNR_UNITS)

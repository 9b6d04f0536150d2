# Commands of the simulator, synthesis and equivalence tools
#
# Poppy simulates, gatesyn elaborates and synthesizes. See tools/README.rst.

SIM_TEST := tools/run-test.sh

# Elaboration check of the shipped build; macro models are trusted black boxes
ELAB = tools/elab.sh $(TOP) $(FILELIST) $(BUILD_DIR)/elab

SYNTH = tools/synth.sh $(TOP) $(FILELIST) $(BUILD_DIR)/synth

# Layout of each unit: gatesyn netlist, then laypnr under the stock flow
PNR = NUM_CORES=$(NUM_CORES) PNR_JOBS=$(PNR_JOBS) tools/pnr.sh $(BUILD_DIR) $(PNR_UNITS)

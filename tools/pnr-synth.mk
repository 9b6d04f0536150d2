# Synthesis of one layout unit by gatesyn from the stock flow's variables

# Read after the flow's Makefile, which exports every flow variable to this recipe. gatesyn
# only copies SYNTH_NETLIST_FILES while it is set, so it is taken out and named as the output.

.PHONY: gatesyn-netlist
gatesyn-netlist:
	mkdir -p $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR)
	env -u SYNTH_NETLIST_FILES PNR_TOOL=laypnr gatesyn --orfs -o $(SYNTH_NETLIST_FILES)

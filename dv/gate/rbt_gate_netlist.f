+define+RBT_GATE_NETLIST

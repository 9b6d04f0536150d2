# Verilator's runtime objects alone, read after a build's own make file
.PHONY: runtime
runtime: $(VK_GLOBAL_OBJS)

# Extra rules for a build's own make file

# Verilator's runtime objects alone
.PHONY: runtime
runtime: $(VK_GLOBAL_OBJS)

# Build both headers before any object, so that the largest files start first. They need
# both headers, and without the wait make queued the objects of whichever header was ready
# first ahead of them. The largest file takes minutes and could then end the build alone.
.PHONY: model
model: $(VK_PCH_H).fast.gch $(VK_PCH_H).slow.gch .WAIT $(LARGE_OBJS) sim

# Make before 4.4 reads .WAIT as a file and stops for want of a rule. This empty rule lets
# it build the model, only without the wait.
.WAIT:

# Compile the largest generated files as the slow path, without optimization. They hold
# the testbench's run block, one coroutine with every scenario inlined, which takes GCC
# many minutes at -O1. Their header must be the one precompiled at the same level.
$(LARGE_OBJS): override OPT_FAST := $(OPT_SLOW)
$(LARGE_OBJS): override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(LARGE_OBJS): $(VK_PCH_H).slow.gch

# Coverage builds and runs in Verilator
#
# run_coverage.sh writes each build's top module and file list into its folder, each run's
# test line into its own, and runs.mk, which ties every run to its build. A test starts as
# soon as its model is built, and ready runs start in the order of RUNS.

VERILATOR ?= verilator
COVERAGE_DIR ?= build/coverage
BUILDS ?=
RUNS ?=
TEST_TIMEOUT ?= 7200
SLOT ?= $(CURDIR)/dv/slot.sh

# Compile without optimization, because the builds cost far more processor time than the
# short runs of the coverage list.
OPT_FAST ?= -O0
OPT_SLOW ?= -O0
OPT_GLOBAL ?= -O0
LARGE_MB ?= 8

# The control file must come ahead of the sources to apply to them. Gate deduplication is
# off, because it took 60% of the top-level verilation and merged nothing in any model.
VERILATOR_FLAGS := --cc --exe --main --timing --assert \
  --coverage-line --coverage-user \
  --x-assign unique --x-initial unique \
  --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style \
  -fno-dedup \
  --output-groups 0 -o sim \
  $(CURDIR)/dv/coverage/testbench.vlt

# Flags of one build, named by its folder. The top-level model keeps no dead delayed
# assignment, and the search for them took another 6% of its verilation. The unit models
# do lose some, so they keep the step.
FLAGS_tb_top__dv_top_top := -fno-life-post

COMPILE = $(MAKE) -C $(1) -f V$$(cat $(1)/top).mk OBJCACHE= \
  OPT_FAST='$(OPT_FAST)' OPT_SLOW='$(OPT_SLOW)' OPT_GLOBAL='$(OPT_GLOBAL)'

RUNTIME := $(COVERAGE_DIR)/runtime
DONOR := $(COVERAGE_DIR)/obj/$(or $(word 2,$(BUILDS)),$(BUILDS))

.PHONY: all models
.SECONDARY:
all: $(COVERAGE_DIR)/obj/$(firstword $(BUILDS))/verilated $(RUNTIME)/stamp \
  $(foreach run,$(RUNS),$(COVERAGE_DIR)/run/$(run)/verdict)
models: $(foreach build,$(BUILDS),$(COVERAGE_DIR)/obj/$(build)/sim)

-include $(COVERAGE_DIR)/runs.mk

# Verilate every build. run_coverage.sh removes each stamp and model first, and Verilator
# skips a build whose sources did not change. Note that with a FORCE prerequisite instead,
# make started the top-level verilation late.
$(COVERAGE_DIR)/obj/%/verilated:
	@rm -f $@ $(@D)/sim $(@D)/compiled
	@start=$$(date +%s); \
	if $(SLOT) $(VERILATOR) $(VERILATOR_FLAGS) $(FLAGS_$*) --top-module $$(cat $(@D)/top) \
	  -F $$(cat $(@D)/filelist) -Mdir $(@D) >$(@D)/verilate.log 2>&1; then \
	  echo "$$(( $$(date +%s) - start ))" >$@; \
	  echo "  verilated $* ($$(cat $@) s)"; \
	else \
	  echo "  VERILATION FAILED $*: $$(grep -m1 '%Error' $(@D)/verilate.log)"; \
	  exit 1; \
	fi

# Compile Verilator's runtime once, in the second build, and share it. Every build uses
# the same flags, so the objects are the same. The first build holds the longest runs and
# takes minutes to verilate, and the second is verilated beside it.
$(RUNTIME)/stamp: $(DONOR)/verilated
	+@if $(SLOT) $(call COMPILE,$(DONOR)) -f $(CURDIR)/dv/coverage/model.mk runtime \
	  >$(DONOR)/runtime.log 2>&1; then \
	  mkdir -p $(@D); \
	  cp $(DONOR)/verilated*.o $(@D)/; \
	  touch $@; \
	  echo "  compiled the runtime library"; \
	else \
	  echo "  RUNTIME FAILED: $$(grep -m1 -E 'error|Error' $(DONOR)/runtime.log)"; \
	  exit 1; \
	fi

# Copy the runtime in after verilation, newer than the build's make file, then compile
# the model under the caller's job server. The precompiled headers and objects are removed
# once the model links, because together they take gigabytes.
$(COVERAGE_DIR)/obj/%/sim: $(COVERAGE_DIR)/obj/%/verilated $(RUNTIME)/stamp
	@cp $(RUNTIME)/verilated*.o $(@D)/
	+@start=$$(date +%s); \
	large=$$(find $(@D) -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' -size +$(LARGE_MB)M \
	  -printf '%f ' | sed 's/\.cpp /.o /g'); \
	if $(SLOT) $(call COMPILE,$(@D)) -f $(CURDIR)/dv/coverage/model.mk LARGE_OBJS="$$large" \
	  model >$(@D)/compile.log 2>&1 && [ -x $@ ]; then \
	  echo "$$(( $$(date +%s) - start ))" >$(@D)/compiled; \
	  rm -f $(@D)/*.gch $(@D)/*.o; \
	  echo "  compiled $* ($$(cat $(@D)/compiled) s)"; \
	else \
	  echo "  COMPILE FAILED $*: $$(grep -m1 -E 'error|Error' $(@D)/compile.log)"; \
	  exit 1; \
	fi

# Run one test from a random start state with its seed and plusargs. A failed test still
# leaves its verdict, so that make goes on with the others.
$(COVERAGE_DIR)/run/%/verdict:
	@read -r name filelist top seed dut plusargs <$(@D)/test; \
	start=$$(date +%s); \
	if $(SLOT) timeout $(TEST_TIMEOUT) $^ +verilator+rand+reset+2 "+verilator+seed+$$seed" \
	  "+verilator+coverage+file+$(@D)/coverage.dat" $$plusargs >$(@D)/log 2>&1 && \
	  grep -q 'Verilog \$$finish' $(@D)/log && ! grep -q '%Error' $(@D)/log && \
	  [ -s $(@D)/coverage.dat ]; then \
	  verdict=pass; \
	else \
	  verdict=fail; \
	fi; \
	echo "$$(( $$(date +%s) - start ))" >$(@D)/seconds; \
	echo $$verdict >$@; \
	echo "  $$verdict $* ($$(cat $(@D)/seconds) s)"

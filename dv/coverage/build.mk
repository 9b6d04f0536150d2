# Coverage builds in Verilator
#
# Each build folder holds its top module in `top` and its file list in `filelist`. The
# build is verilated there, then its C++ is compiled one file per job, so one make -j
# keeps every core busy across all builds. TOP_BUILDS names the builds of the whole core.

VERILATOR ?= verilator
COVERAGE_DIR ?= build/coverage
BUILDS ?=

# The generated C++ is large, so the fast path gets -O1 and the rest -O0. The default -Os
# took several times longer to build.
OPT_FAST ?= -O1
OPT_SLOW ?= -O0
OPT_GLOBAL ?= -O1
LARGE_MB ?= 8

VERILATOR_FLAGS := --cc --exe --main --timing --assert \
  --coverage-line --coverage-user \
  --x-assign unique --x-initial unique \
  --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style \
  --output-groups 0 -o sim

COMPILE = $(MAKE) -C $(1) -f V$$(cat $(1)/top).mk OBJCACHE= \
  OPT_FAST='$(OPT_FAST)' OPT_SLOW='$(OPT_SLOW)' OPT_GLOBAL='$(OPT_GLOBAL)'

RUNTIME := $(COVERAGE_DIR)/runtime
DONOR := $(COVERAGE_DIR)/obj/$(lastword $(BUILDS))
UNIT_BUILDS := $(filter-out $(TOP_BUILDS) $(lastword $(BUILDS)),$(BUILDS))

.PHONY: all FORCE
.SECONDARY:
all: $(foreach build,$(BUILDS),$(COVERAGE_DIR)/obj/$(build)/sim)

# Verilate every time; Verilator skips the run when no source changed
$(COVERAGE_DIR)/obj/%/verilated: FORCE
	@rm -f $@ $(@D)/sim $(@D)/compiled
	@start=$$(date +%s); \
	if $(VERILATOR) $(VERILATOR_FLAGS) --top-module $$(cat $(@D)/top) \
	  -F $$(cat $(@D)/filelist) -Mdir $(@D) >$(@D)/verilate.log 2>&1; then \
	  echo "$$(( $$(date +%s) - start ))" >$@; \
	  echo "  verilated $* ($$(cat $@) s)"; \
	else \
	  echo "  VERILATION FAILED $*: $$(grep -m1 '%Error' $(@D)/verilate.log)"; \
	  exit 1; \
	fi

# Verilate the top-level builds ahead of the units, so their long compiles start first
$(foreach build,$(UNIT_BUILDS),$(COVERAGE_DIR)/obj/$(build)/verilated): | \
  $(foreach build,$(TOP_BUILDS),$(COVERAGE_DIR)/obj/$(build)/verilated)

# Compile Verilator's runtime once, in the last build, and share it. Every build uses the
# same flags, so the objects are the same.
$(RUNTIME)/stamp: $(DONOR)/verilated
	+@if $(call COMPILE,$(DONOR)) -f $(CURDIR)/dv/coverage/model.mk runtime \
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
# the model under the caller's job server
$(COVERAGE_DIR)/obj/%/sim: $(COVERAGE_DIR)/obj/%/verilated $(RUNTIME)/stamp
	@cp $(RUNTIME)/verilated*.o $(@D)/
	+@start=$$(date +%s); \
	large=$$(find $(@D) -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' -size +$(LARGE_MB)M \
	  -printf '%f ' | sed 's/\.cpp /.o /g'); \
	if $(call COMPILE,$(@D)) -f $(CURDIR)/dv/coverage/model.mk LARGE_OBJS="$$large" \
	  >$(@D)/compile.log 2>&1 && [ -x $@ ]; then \
	  echo "$$(( $$(date +%s) - start ))" >$(@D)/compiled; \
	  echo "  compiled $* ($$(cat $(@D)/compiled) s)"; \
	else \
	  echo "  COMPILE FAILED $*: $$(grep -m1 -E 'error|Error' $(@D)/compile.log)"; \
	  exit 1; \
	fi

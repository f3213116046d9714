# Tegmine-GCH build, lint, test and structural checks
SHELL := /bin/bash
BUILD ?= build
RTL_F := rtl/tg_top.f
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR ?= /tmp

# Shipped builds: the full block and the reduced one (2 CUs, 2 slices)
BUILDS := full small
PARAMS_full :=
PARAMS_small := NumCu=2 NumSlice=2

# Loops that cross module boundaries are looked for in the reduced build,
# which slang hands to Yosys flattened; the full build keeps its hierarchy and
# is checked module by module, because the flat full block takes Yosys over
# ten minutes and 10 GB for the same structure.
HIERARCHY_full := --keep-hierarchy
HIERARCHY_small :=

.PHONY: all lint test elab model clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD)/lint-$*
	$(VERILATOR) --lint-only -Wall --top-module tg_top rtl/lint.vlt -f $(RTL_F) \
	  $(addprefix -G,$(PARAMS_$*)) -Mdir $(BUILD)/lint-$*
	$(SLANG) --quiet -f $(RTL_F) --top tg_top $(addprefix -G ,$(PARAMS_$*))
	@echo "lint $*: clean"

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab-$*
	sed 's|{PARAMS}|$(addprefix -G ,$(PARAMS_$*))|; s|{HIERARCHY}|$(HIERARCHY_$*)|' syn/elab.ys \
	  > $(BUILD)/elab-$*/elab.ys
	$(YOSYS) -q -l $(BUILD)/elab-$*/yosys.log -s $(BUILD)/elab-$*/elab.ys
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

include dv/unit.mk
include dv/dv.mk
include syn/syn.mk

# Unit benches first, then the top-level suite, whose summary closes the run
test:
	$(MAKE) --no-print-directory unit-test
	$(MAKE) --no-print-directory dv-test

model:
	MODEL_OUT=$(BUILD)/model dv/model/run.sh

clean:
	rm -rf $(BUILD)

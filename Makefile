# Tegmine-GCH build, lint, test and structural checks
SHELL := /bin/bash
BUILD ?= build
RTL_F := rtl/tg_top.f
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR ?= /tmp
RTL_FILES := $(shell grep -v '^[+-]' $(RTL_F)) $(wildcard rtl/common/*.svh)

# Job counts are given for eight cores and scaled to the cores this process
# may use, rounded up and never past them (CORES=N overrides the count)
CORES ?= $(shell nproc)
jobs = $(shell echo $$(( ($(1) * $(CORES) + 7) / 8 < $(CORES) ? ($(1) * $(CORES) + 7) / 8 : $(CORES) )))

# Verilator builds share compiled objects through ccache where it is installed;
# the mutants rebuild the same design with one line changed.
OBJCACHE_FLAG := $(if $(shell command -v ccache),OBJCACHE=ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

# Shipped builds: the full block and the reduced one (2 CUs, 2 slices)
BUILDS := full small
PARAMS_full :=
PARAMS_small := NumCu=2 NumSlice=2

# Structural checks. Loops that cross module boundaries are looked for in the
# reduced build, which slang hands to Yosys flattened. At full size every L1
# and every slice is one module, since the CU and slice numbers are ports, but
# slang's kept hierarchy makes a module per instance. So the top is read with
# the L1 and the slice as black boxes, and one L1 and one slice at full-size
# parameters are read on their own; each part is checked module by module.
ELAB_PARTS := small full full-l1 full-l2
ELAB_TOP_small := tg_top
ELAB_TOP_full := tg_top
ELAB_TOP_full-l1 := tg_l1
ELAB_TOP_full-l2 := tg_l2
ELAB_OPTIONS_small := -G NumCu=2 -G NumSlice=2
ELAB_OPTIONS_full := --keep-hierarchy --blackboxed-module tg_l1 --blackboxed-module tg_l2
ELAB_OPTIONS_full-l1 := --keep-hierarchy -G NumSlice=8
ELAB_OPTIONS_full-l2 := --keep-hierarchy -G NumSlice=8 -G NumCu=16

.PHONY: all lint test elab model clean $(addprefix elab-,$(ELAB_PARTS)) \
	$(foreach tool,lint lint-verilator lint-slang,$(addprefix $(tool)-,$(BUILDS)))

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

# Verilator and slang run as separate jobs, so that make -j runs them side by side
$(addprefix lint-,$(BUILDS)): lint-%: lint-verilator-% lint-slang-%

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@mkdir -p $(BUILD)/lint-$*
	@start=$$(date +%s); \
	echo "$(VERILATOR) --lint-only -Wall --top-module tg_top rtl/lint.vlt -f $(RTL_F) $(addprefix -G,$(PARAMS_$*))"; \
	$(VERILATOR) --lint-only -Wall --top-module tg_top rtl/lint.vlt -f $(RTL_F) \
	  $(addprefix -G,$(PARAMS_$*)) -Mdir $(BUILD)/lint-$* \
	  && echo "lint $* (Verilator): clean ($$(( $$(date +%s) - start ))s)"

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@start=$$(date +%s); \
	echo "$(SLANG) --quiet -f $(RTL_F) --top tg_top $(addprefix -G ,$(PARAMS_$*))"; \
	$(SLANG) --quiet -f $(RTL_F) --top tg_top $(addprefix -G ,$(PARAMS_$*)) \
	  && echo "lint $* (slang): clean ($$(( $$(date +%s) - start ))s)"

elab: $(addprefix elab-,$(ELAB_PARTS))

$(addprefix elab-,$(ELAB_PARTS)): elab-%:
	@mkdir -p $(BUILD)/elab-$*
	@date +%s > $(BUILD)/elab-$*/start
	sed 's|{TOP}|$(ELAB_TOP_$*)|g; s|{OPTIONS}|$(ELAB_OPTIONS_$*)|' syn/elab.ys > $(BUILD)/elab-$*/elab.ys
	$(YOSYS) -q -l $(BUILD)/elab-$*/yosys.log -s $(BUILD)/elab-$*/elab.ys
	@echo "elab $*: no latch, loop, undriven or multiply driven net ($$(( $$(date +%s) - $$(cat $(BUILD)/elab-$*/start) ))s)"

include dv/unit.mk
include dv/dv.mk
include dv/cov.mk
include dv/mutants.mk
include syn/syn.mk
include formal/formal.mk

# Unit benches, top-level builds and tests share one pool of DV_JOBS jobs,
# longest first, and a test starts as soon as its configuration is built.
# The top-level summary closes the run.
test:
	@rm -rf $(DV_BUILD)/results; mkdir -p $(DV_BUILD)/results $(DV_BUILD)/logs
	@$(MAKE) --no-print-directory -k -j $(DV_JOBS) DV_POOL=1 $(JOB_ORDER) || true
	@status=0; \
	$(MAKE) --no-print-directory unit-summary || status=1; \
	$(MAKE) --no-print-directory dv-summary || status=1; \
	exit $$status

model:
	MODEL_OUT=$(BUILD)/model dv/model/run.sh

clean:
	rm -rf $(BUILD)

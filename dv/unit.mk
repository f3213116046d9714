# Unit testbenches: every dv/unit/<unit>/tb_<name>.sv against the whole RTL file list

UNIT_BUILD ?= build/unit
UNIT_JOBS  ?= $(call jobs,4)
UNIT_BUILD_JOBS ?= $(call jobs,2)
UNIT_BENCHES := $(wildcard dv/unit/*/tb_*.sv)
UNIT_INCLUDES := $(wildcard dv/unit/common/*.svh)
UNIT_NAMES   := $(patsubst tb_%.sv,%,$(notdir $(UNIT_BENCHES)))
UNIT_RESULTS := $(UNIT_NAMES:%=$(UNIT_BUILD)/%/result)
UNIT_TIMEOUT ?= 600

# The benches run for seconds, so loops stay rolled, modules stay separate and
# the C++ is compiled without optimization: the generated code is a fifth of
# the size and builds in about half the time. Separate modules also let a
# mutant rebuild reuse the objects of every module it leaves unchanged.
UNIT_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Idv/unit/common -Idv/tb \
	-Wno-style --unroll-count 4 -fno-inline --build-jobs $(UNIT_BUILD_JOBS) \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 $(OBJCACHE_FLAG)"

# Hooks for other flows, coverage among them: extra Verilator options, and
# extra arguments to every bench run
UNIT_EXTRA_FLAGS ?=
UNIT_RUN_ARGS    ?=

# Files of formal/ that benches compile: concurrent forms of proof properties
# that their units lack, bound in, and the models they share with the proofs
UNIT_FORMAL_xbar       := formal/tg_xbar_req_track.sv formal/tg_xbar_req_bind.sv
UNIT_FORMAL_l2         := formal/tg_l2_excl_reads.sv formal/tg_l2_excl_bind.sv
UNIT_FORMAL_l1wr_track := formal/tg_l1wr_track_markers.sv
UNIT_FORMAL := $(UNIT_FORMAL_xbar) $(UNIT_FORMAL_l2) $(UNIT_FORMAL_l1wr_track)

# Benches that run another bench with other parameters
UNIT_FILES_wfq_late        := dv/unit/wfq/tb_wfq.sv
UNIT_FILES_wfq_late_charge := dv/unit/wfq/tb_wfq.sv

.PHONY: unit-test unit-run unit-summary

$(UNIT_BUILD)/%/sim: $(RTL_F) $(UNIT_BENCHES) $(UNIT_INCLUDES) $(RTL_FILES) $(UNIT_FORMAL)
	@bench=$$(ls dv/unit/*/tb_$*.sv); dir=$(UNIT_BUILD)/$*; mkdir -p $$dir; \
	top=$$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $$bench | head -n 1); \
	verilator $(UNIT_VERILATOR_FLAGS) $(UNIT_EXTRA_FLAGS) --top-module $$top -f $(RTL_F) $(UNIT_FORMAL_$*) $(UNIT_FILES_$*) $$bench \
	  --Mdir $$dir/obj -o ../sim > $$dir/build.log 2>&1

# The CU model bench compiles the top-level testbench package
$(UNIT_BUILD)/cu_handback/sim $(UNIT_BUILD)/cu_handback/result: $(wildcard dv/tb/*.svh dv/tb/*.sv)

# Each bench builds and runs in its own folder; its last summary line must
# report no failure.
$(UNIT_BUILD)/%/result: $(RTL_F) $(UNIT_BENCHES) $(UNIT_INCLUDES) $(RTL_FILES)
	@dir=$(UNIT_BUILD)/$*; mkdir -p $$dir; start=$$(date +%s); \
	if ! $(MAKE) --no-print-directory $$dir/sim; then \
	  echo "FAIL  unit $* (build), log $$dir/build.log" > $@; exit 0; \
	fi; \
	timeout $(UNIT_TIMEOUT) $$dir/sim +verilator+seed+1 $(UNIT_RUN_ARGS) > $$dir/run.log 2>&1 < /dev/null; status=$$?; \
	echo $$(( $$(date +%s) - start )) > $$dir/seconds; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$dir/run.log | tail -n 1); \
	if [ $$status -eq 0 ] && echo "$$summary" | grep -q ' 0 failed$$'; then \
	  echo "pass  unit $* ($$summary checks)" > $@; \
	else \
	  echo "FAIL  unit $* ($${summary:-no summary}), log $$dir/run.log" > $@; \
	fi

unit-run: $(UNIT_RESULTS)

unit-test:
	@$(MAKE) --no-print-directory -j $(UNIT_JOBS) unit-run
	@$(MAKE) --no-print-directory unit-summary

unit-summary:
	@cat $(UNIT_RESULTS); \
	passed=$$(cat $(UNIT_RESULTS) | grep -c '^pass'); \
	failed=$$(cat $(UNIT_RESULTS) | grep -c '^FAIL'); \
	echo "units: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

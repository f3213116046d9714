# Unit testbenches: every dv/unit/<unit>/tb_*.sv against the whole RTL file list

UNIT_BUILD ?= build/unit
UNIT_JOBS  ?= 2
UNITS      := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb_*.sv))))

UNIT_VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
	-Wno-style --build-jobs $(UNIT_JOBS) -CFLAGS -O1

.PHONY: unit-test

unit-test:
	@set -u; passed=0; failed=0; \
	for unit in $(UNITS); do \
	  dir=$(UNIT_BUILD)/$$unit; mkdir -p $$dir; \
	  bench=$$(ls dv/unit/$$unit/tb_*.sv); \
	  top=$$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $$bench | head -n 1); \
	  if ! verilator $(UNIT_VERILATOR_FLAGS) --top-module $$top -f $(RTL_F) $$bench \
	      --Mdir $$dir/obj -o ../sim > $$dir/build.log 2>&1; then \
	    echo "FAIL  unit $$unit (build), log $$dir/build.log"; failed=$$((failed + 1)); continue; \
	  fi; \
	  timeout 600 $$dir/sim +verilator+seed+1 > $$dir/run.log 2>&1 < /dev/null; status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$dir/run.log | tail -n 1); \
	  if [ $$status -eq 0 ] && echo "$$summary" | grep -q ' 0 failed$$'; then \
	    echo "pass  unit $$unit ($$summary checks)"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL  unit $$unit ($${summary:-no summary}), log $$dir/run.log"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "units: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

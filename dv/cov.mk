# Coverage of the small and mid tests and the unit benches, on builds with
# line, branch and user coverage, each run writing its own data file. The
# data is merged and summed by RTL file after the waivers. The full size
# repeats the modules of the mid build, so it is not measured.
#
# make coverage runs those tests and benches again under build/cov. With
# COVERAGE=1, make test instruments its own small and mid builds and unit
# benches instead, and make coverage-report COVERAGE=1 reads their data, so
# the suite and the coverage share their runs.

COV_BUILD   ?= build/cov
COV_CONFIGS ?= small mid
COV_TARGET  ?= 90
COV_WAIVERS ?= dv/cov/waivers.txt
COV_JOBS    ?= $(DV_JOBS)
COV_TB      ?= $(COV_BUILD)/tb
COV_UNIT    ?= $(COV_BUILD)/unit

# Testbench code is left out of the measure by dv/cov/cov.vlt, which must be
# read ahead of every source.
COV_FLAGS := --coverage-line --coverage-user dv/cov/cov.vlt

ifeq ($(COVERAGE),1)
$(foreach config,$(COV_CONFIGS),$(eval DV_EXTRA_FLAGS_$(config) := $(COV_FLAGS)))
DV_RUN_ARGS       = +verilator+coverage+file+$(DV_BUILD)/logs/$*.dat
UNIT_EXTRA_FLAGS := $(COV_FLAGS)
UNIT_RUN_ARGS     = +verilator+coverage+file+$(UNIT_BUILD)/$*/coverage.dat
COV_TB           := $(DV_BUILD)
COV_UNIT         := $(UNIT_BUILD)
endif

COV_LIST := $(shell awk '!/^[ \t]*\#/ && NF >= 3 && index(" $(COV_CONFIGS) ", " " $$2 " ") \
	{print $$1 "." $$2 "." $$3}' $(wildcard dv/tests/tests*.txt) 2>/dev/null)

.PHONY: coverage coverage-run coverage-report

coverage:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory coverage-run || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: $$(( $$(date +%s) - start ))s"; \
	exit $$status

coverage-run:
	@mkdir -p $(COV_BUILD)
	@awk '!/^[ \t]*#/ && NF >= 3 && index(" $(COV_CONFIGS) ", " " $$2 " ")' \
	  $(wildcard dv/tests/tests*.txt) > $(COV_BUILD)/tests.txt
	@rm -f $(COV_TB)/logs/*.dat $(COV_UNIT)/*/coverage.dat
	@$(MAKE) --no-print-directory COVERAGE=1 DV_BUILD=$(COV_TB) UNIT_BUILD=$(COV_UNIT) \
	  DV_TESTS=$(COV_BUILD)/tests.txt DV_JOBS=$(COV_JOBS) test

# Every passing test and every bench must leave a data file. A test reported
# known (its recorded failure and no other, see dv/verdict.sh) ends in
# $$fatal, which writes no data, so it is listed.
coverage-report:
	@set -e; mkdir -p $(COV_BUILD); data=""; missing=0; \
	for test in $(COV_LIST); do \
	  result=$$(cut -d " " -f 1 $(COV_TB)/results/$$test.result 2>/dev/null || echo none); \
	  file=$(COV_TB)/logs/$$test.dat; \
	  if [ -s $$file ]; then data="$$data $$file"; \
	  elif [ "$$result" = known ]; then echo "no data from $$test (known failure)"; \
	  else echo "FAIL  no coverage data from test $$test ($$result)"; missing=1; fi; \
	done; \
	for bench in $(UNIT_NAMES); do \
	  file=$(COV_UNIT)/$$bench/coverage.dat; \
	  if [ -s $$file ]; then data="$$data $$file"; \
	  else echo "FAIL  no coverage data from unit bench $$bench"; missing=1; fi; \
	done; \
	[ -n "$$data" ] || { echo "FAIL  no coverage data"; exit 1; }; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $$data; \
	rm -rf $(COV_BUILD)/annotated; \
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat > /dev/null; \
	status=0; \
	awk -v target=$(COV_TARGET) -v waiver_list=$(COV_WAIVERS) -v source_list=$(RTL_F) \
	  -f dv/cov/record.awk -f dv/cov/summary.awk $(COV_BUILD)/merged.dat > $(COV_BUILD)/summary.txt || status=1; \
	awk -f dv/cov/record.awk -f dv/cov/points.awk $(COV_BUILD)/merged.dat > $(COV_BUILD)/points.txt || status=1; \
	cat $(COV_BUILD)/summary.txt $(COV_BUILD)/points.txt; \
	echo "$$(echo $$data | wc -w) data files merged, annotated sources in $(COV_BUILD)/annotated"; \
	[ $$missing -eq 0 ] && [ $$status -eq 0 ]

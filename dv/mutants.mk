# Mutants: every row of the table applied to its own copy of the RTL and run
# against its test, several at a time. Every test must first pass unchanged.

MUTANT_TABLE   ?= dv/mutants/mutants.tsv
MUTANT_BUILD   ?= build/mutants
MUTANT_JOBS    ?= $(call jobs,2)
MUTANT_BUILD_JOBS ?= $(call jobs,2)
MUTANT_TIMEOUT ?= 300
MUTANT_WAIVERS := 2

MUTANT_IDS   := $(shell awk -F '\t' '!/^\#/ && NF {print $$1}' $(MUTANT_TABLE))
MUTANT_TESTS := $(sort $(shell awk -F '\t' '!/^\#/ && NF {print $$7}' $(MUTANT_TABLE)))
MUTANT_UNITS := $(patsubst unit:%,$(UNIT_BUILD)/%/result,$(filter unit:%,$(MUTANT_TESTS)))
MUTANT_TOPS  := $(filter-out unit:%,$(MUTANT_TESTS))

.PHONY: mutants mutants-run mutants-baseline

$(MUTANT_BUILD)/%.result: FORCE
	@mkdir -p $(MUTANT_BUILD)
	@MUTANT_TABLE=$(MUTANT_TABLE) MUTANT_BUILD=$(MUTANT_BUILD) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  MUTANT_BUILD_JOBS=$(MUTANT_BUILD_JOBS) \
	  dv/mutants/run.sh $* > $@ 2>&1 || echo "error       $* (run.sh failed)" >> $@
	@cat $@

FORCE:

mutants-run: $(MUTANT_IDS:%=$(MUTANT_BUILD)/%.result)

# The tests of the table on the unchanged RTL. A top-level test that passed
# in the suite on the same build is not run again.
mutants-baseline:
	@$(MAKE) --no-print-directory -j $(MUTANT_JOBS) $(MUTANT_UNITS) \
	  $(sort $(foreach test,$(MUTANT_TOPS),$(DV_BUILD)/$(word 1,$(subst :, ,$(test)))/Vtb_top))
	@failed=0; \
	for result in $(MUTANT_UNITS); do \
	  grep -q '^pass' $$result || { echo "baseline fails: $$(cat $$result)"; failed=1; }; \
	done; \
	for test in $(MUTANT_TOPS); do \
	  IFS=: read -r config name seed <<< "$$test"; log=$(MUTANT_BUILD)/base.$$config.$$name.$$seed.log; \
	  suite=$(DV_BUILD)/results/$$name.$$config.$$seed.result; \
	  if [ $$suite -nt $(DV_BUILD)/$$config/Vtb_top ] && grep -q '^pass' $$suite; then continue; fi; \
	  mkdir -p $(MUTANT_BUILD); \
	  timeout $(MUTANT_TIMEOUT) $(DV_BUILD)/$$config/Vtb_top +test=$$name +seed=$$seed \
	    +verilator+seed+$$seed +verilator+rand+reset+2 +verilator+coverage+file+$$log.dat \
	    > $$log 2>&1 < /dev/null \
	    && grep -q "^TEST PASSED $$name" $$log || { echo "baseline fails: $$test, log $$log"; failed=1; }; \
	done; \
	[ $$failed -eq 0 ] && echo "baseline: every test of the table passes unchanged"

mutants: mutants-baseline
	@$(MAKE) --no-print-directory -k -j $(MUTANT_JOBS) mutants-run || true
	@results="$(MUTANT_IDS:%=$(MUTANT_BUILD)/%.result)"; \
	echo; cat $$results 2>/dev/null | sort -k 2; \
	count() { cat $$results 2>/dev/null | grep -c "^$$1"; }; \
	missing=0; for result in $$results; do [ -s $$result ] || missing=$$((missing + 1)); done; \
	echo "mutants: $$(count killed) killed, $$(count survived) survived, $$(count equivalent) equivalent," \
	  "$$(count waived) waived, $$(count known) known," \
	  "$$(count timeout) timed out, $$(count 'build error') build errors, $$(count 'line gone') lines gone," \
	  "$$(( $$(count error) + missing )) errors"; \
	[ $$(count survived) -eq 0 ] && [ $$(count timeout) -eq 0 ] && [ $$missing -eq 0 ] \
	  && [ $$(count error) -eq 0 ] && [ $$(count waived) -le $(MUTANT_WAIVERS) ]

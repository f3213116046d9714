# Top-level simulation: one Verilator build per configuration, then every
# test of the dv/tests/tests*.txt lists on its configuration, several at a time.

DV_BUILD    ?= build/tb
DV_RTL_F    ?= rtl/tg_top.f
DV_TESTS    ?= $(wildcard dv/tests/tests*.txt)
DV_JOBS     ?= 4
DV_TIMEOUT  ?= 600

DV_PARAMS_full  := -GNumCu=16 -GNumSlice=8
DV_PARAMS_small := -GNumCu=2 -GNumSlice=2
DV_PARAMS_mid   := -GNumCu=4 -GNumSlice=2

# Loops stay rolled, modules stay separate and the full build is compiled at
# -O0 because the full-size design otherwise takes several times longer to
# compile than its tests take to run.
DV_OPT_full  ?= -O0
DV_OPT_small ?= -O1
DV_OPT_mid   ?= -O1

DV_TB_SRC := dv/tb/tb_if.sv dv/tb/tb_pkg.sv dv/tb/tb_top.sv
DV_TB_INC := $(wildcard dv/tb/*.svh)

DV_VERILATOR_FLAGS := --binary --timing --assert --top-module tb_top --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 -fno-inline \
	-Idv/tb --build-jobs $(DV_JOBS)

DV_LIST    := $(shell awk '!/^[ \t]*\#/ && NF >= 3 {print $$1 "." $$2 "." $$3}' $(DV_TESTS) 2>/dev/null)
DV_CONFIGS := $(sort $(foreach test,$(DV_LIST),$(word 2,$(subst ., ,$(test)))))
# Full-size tests run longest, so they are started first
DV_RESULTS := $(foreach config,full mid small,$(foreach test,$(DV_LIST),\
	$(if $(filter $(config),$(word 2,$(subst ., ,$(test)))),$(DV_BUILD)/results/$(test).result)))

.PHONY: dv-build dv-test dv-results

dv-build: $(foreach config,$(DV_CONFIGS),$(DV_BUILD)/$(config)/Vtb_top)

$(DV_BUILD)/%/Vtb_top: $(DV_RTL_F) $(DV_TB_SRC) $(DV_TB_INC) $(shell grep -v '^[+-]' $(DV_RTL_F) 2>/dev/null)
	@mkdir -p $(DV_BUILD)/$*
	@echo "building $* configuration"
	@verilator $(DV_VERILATOR_FLAGS) $(DV_PARAMS_$*) -MAKEFLAGS "OPT_FAST=$(DV_OPT_$*) OPT_SLOW=-O0 $(OBJCACHE_FLAG)" \
		-f $(DV_RTL_F) $(DV_TB_SRC) --Mdir $(DV_BUILD)/$*/obj -o ../Vtb_top > $(DV_BUILD)/$*/build.log 2>&1 \
		|| (tail -n 30 $(DV_BUILD)/$*/build.log; exit 1)

# One result line per test: status, name, configuration, seed, time
$(DV_BUILD)/results/%.result:
	@set -- $(subst ., ,$*); name=$$1; config=$$2; seed=$$3; \
	log=$(DV_BUILD)/logs/$*.log; start=$$(date +%s); \
	timeout $(DV_TIMEOUT) $(DV_BUILD)/$$config/Vtb_top +test=$$name +seed=$$seed \
	  +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 < /dev/null; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	known=$$(awk -v n=$$name -v c=$$config -v s=$$seed '$$1 == n && $$2 == c && $$3 == s && $$4 == "known"' $(DV_TESTS)); \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED $$name" $$log; then result=pass; \
	elif [ -n "$$known" ]; then result=known; else result=FAIL; fi; \
	echo "$$result $$name $$config $$seed $${seconds}s" > $@; \
	printf '%-5s %-28s %-5s seed %-4s %5ss\n' $$result $$name $$config $$seed $$seconds; \
	if [ $$result = FAIL ]; then grep -m 3 -E "^ERROR|%Error" $$log | cut -c 1-200 | sed 's/^/      /'; fi

dv-results: $(DV_RESULTS)

dv-test:
	@for config in $(DV_CONFIGS); do $(MAKE) --no-print-directory $(DV_BUILD)/$$config/Vtb_top || exit 1; done
	@rm -rf $(DV_BUILD)/results; mkdir -p $(DV_BUILD)/results $(DV_BUILD)/logs
	@$(MAKE) --no-print-directory -k -j $(DV_JOBS) dv-results || true
	@passed=0; failed=0; \
	for test in $(DV_LIST); do \
	  set -- $$(cat $(DV_BUILD)/results/$$test.result 2>/dev/null || echo "FAIL $$test"); \
	  case $$1 in \
	    pass) passed=$$((passed + 1));; \
	    known) awk -v n=$$2 -v c=$$3 -v s=$$4 '$$1 == n && $$2 == c && $$3 == s { \
	             $$1 = $$2 = $$3 = $$4 = ""; sub(/^ +/, ""); print "known failure: " n " " c " seed " s ": " $$0 }' \
	             $(DV_TESTS);; \
	    *) failed=$$((failed + 1));; \
	  esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

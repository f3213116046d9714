# Top-level simulation: one Verilator build per configuration, then every
# test of the dv/tests/tests*.txt lists on its configuration, several at a time.

DV_BUILD    ?= build/tb
DV_RTL_F    ?= rtl/tg_top.f
DV_TESTS    ?= $(wildcard dv/tests/tests*.txt)
DV_JOBS     ?= $(call jobs,4)

# Seconds a test may run. The full-size share tests run a long measuring span
# over all 16 CUs, and one of them needs about 950 s on eight cores, so the
# tests matched by DV_SLOW (name.configuration, % as a wildcard) get
# DV_TIMEOUT_SLOW and every other test DV_TIMEOUT.
DV_TIMEOUT      ?= 600
DV_TIMEOUT_SLOW ?= 1500
DV_SLOW         ?= target_bandwidth_share_%.full target_share_%.full

DV_PARAMS_full  := -GNumCu=16 -GNumSlice=8
DV_PARAMS_small := -GNumCu=2 -GNumSlice=2
DV_PARAMS_mid   := -GNumCu=4 -GNumSlice=2

# Loops stay rolled and modules stay separate. Every build is compiled at -O1,
# because the full-size tests ran for 85 minutes in all at -O0, against
# minutes of extra compilation spread over the build jobs.
DV_OPT_full  ?= -O1
DV_OPT_small ?= -O1
DV_OPT_mid   ?= -O1

# Hooks for other flows, coverage among them: extra Verilator options per
# configuration, and extra arguments to every test run
DV_RUN_ARGS ?=

DV_TB_SRC := dv/tb/tb_if.sv dv/tb/tb_pkg.sv dv/tb/tb_top.sv
DV_TB_INC := $(wildcard dv/tb/*.svh)

# The generated C++ is compiled in DV_GROUPS files whatever the job count, so
# that a build with other jobs, a mutant's among them, finds the unchanged
# files in the compiler cache.
DV_GROUPS ?= 6

DV_VERILATOR_FLAGS := --binary --timing --assert --top-module tb_top --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 -fno-inline \
	-Idv/tb --output-groups $(DV_GROUPS)

# The full build is on the longest path of the run and compiles with every
# job, the reduced builds with two each beside it
DV_BUILD_JOBS_full  ?= $(DV_JOBS)

# A lock file that full-size builds of several checkouts on one machine take
# in turn, because each needs about 1.5 GB (unset, no lock is taken)
DV_FULL_LOCK ?=
DV_BUILD_JOBS_small ?= $(call jobs,2)
DV_BUILD_JOBS_mid   ?= $(call jobs,2)

DV_LIST    := $(shell awk '!/^[ \t]*\#/ && NF >= 3 {print $$1 "." $$2 "." $$3}' $(DV_TESTS) 2>/dev/null)
DV_CONFIGS := $(sort $(foreach test,$(DV_LIST),$(word 2,$(subst ., ,$(test)))))
DV_RESULTS := $(DV_LIST:%=$(DV_BUILD)/results/%.result)

# Jobs start longest first. dv/tests/times.txt holds the seconds of a recent
# run (name, configuration, seed, seconds; configuration unit for a unit
# bench, with its build), and a job missing there is placed by its
# configuration. make dv-times rewrites the file from the last run.
DV_TIMES ?= dv/tests/times.txt
DV_GUESS := full 150 mid 30 small 10 unit 60
JOB_ORDER := $(shell { awk '{print "time", $$0}' $(DV_TIMES) 2>/dev/null; \
	awk '!/^[ \t]*\#/ && NF >= 3 {print "job", $$1, $$2, $$3}' $(DV_TESTS) 2>/dev/null; \
	for name in $(UNIT_NAMES); do echo "job $$name unit 1"; done; } | \
	awk -v guess="$(DV_GUESS)" 'BEGIN {count = split(guess, pair, " "); \
	  for (position = 1; position < count; position += 2) fallback[pair[position]] = pair[position + 1]} \
	  $$1 == "time" {seconds[$$2 "." $$3 "." $$4] = $$5; next} \
	  {key = $$2 "." $$3 "." $$4; \
	   target = ($$3 == "unit") ? "$(UNIT_BUILD)/" $$2 "/result" : "$(DV_BUILD)/results/" key ".result"; \
	   print (key in seconds) ? seconds[key] : fallback[$$3], target}' | \
	sort -s -k1,1nr | cut -d " " -f 2)
DV_ORDER := $(filter $(DV_BUILD)/results/%,$(JOB_ORDER))

# The builds lead the pool, the full one first, so that no configuration's
# tests wait for a build that a slot of unit benches held back
JOB_ORDER := $(foreach config,full mid small,$(if $(filter $(config),$(DV_CONFIGS)),$(DV_BUILD)/$(config)/Vtb_top)) \
	$(JOB_ORDER)

# In the pool of make test every other job waits for the full build. Make
# starts a goal whose prerequisite was still being built only after every
# later goal, so without this the longest tests would run last.
ifeq ($(DV_POOL),1)
ifneq ($(filter full,$(DV_CONFIGS)),)
$(UNIT_RESULTS) $(foreach result,$(DV_RESULTS),$(if $(findstring .full.,$(result)),,$(result))): | $(DV_BUILD)/full/Vtb_top
endif
endif

.PHONY: dv-build dv-test dv-results dv-summary dv-times

dv-build: $(foreach config,$(DV_CONFIGS),$(DV_BUILD)/$(config)/Vtb_top)

$(DV_BUILD)/%/Vtb_top: $(DV_RTL_F) $(DV_TB_SRC) $(DV_TB_INC) $(shell grep -v '^[+-]' $(DV_RTL_F) 2>/dev/null)
	@mkdir -p $(DV_BUILD)/$*
	@echo "building $* configuration"
	@start=$$(date +%s); \
	$(if $(and $(DV_FULL_LOCK),$(filter full,$*)),flock $(DV_FULL_LOCK)) \
	verilator $(DV_VERILATOR_FLAGS) --build-jobs $(DV_BUILD_JOBS_$*) $(DV_PARAMS_$*) $(DV_EXTRA_FLAGS_$*) -MAKEFLAGS "OPT_FAST=$(DV_OPT_$*) OPT_SLOW=-O0 $(OBJCACHE_FLAG)" \
		-f $(DV_RTL_F) $(DV_TB_SRC) --Mdir $(DV_BUILD)/$*/obj -o ../Vtb_top > $(DV_BUILD)/$*/build.log 2>&1 \
		|| { tail -n 30 $(DV_BUILD)/$*/build.log; echo "FAIL  build of the $* configuration"; exit 1; }; \
	split=$$(sed -n 's/.*Walltime [0-9.]* s (elab=\([0-9.]*\), cvt=\([0-9.]*\), bld=\([0-9.]*\)).*/Verilator \1 s and \2 s, C++ \3 s/p' $(DV_BUILD)/$*/build.log); \
	echo "built $* configuration in $$(( $$(date +%s) - start ))s ($$split)" | tee $(DV_BUILD)/$*/build.time

# One result line per test: status, name, configuration, seed, time. A test
# waits only for the build of its own configuration.
.SECONDEXPANSION:
$(DV_BUILD)/results/%.result: $$(DV_BUILD)/$$(word 2,$$(subst ., ,$$*))/Vtb_top
	@mkdir -p $(DV_BUILD)/results $(DV_BUILD)/logs
	@set -- $(subst ., ,$*); name=$$1; config=$$2; seed=$$3; \
	log=$(DV_BUILD)/logs/$*.log; start=$$(date +%s); \
	timeout $(if $(filter $(DV_SLOW),$(basename $*)),$(DV_TIMEOUT_SLOW),$(DV_TIMEOUT)) $(DV_BUILD)/$$config/Vtb_top +test=$$name +seed=$$seed \
	  +verilator+seed+$$seed +verilator+rand+reset+2 $(DV_RUN_ARGS) > $$log 2>&1 < /dev/null; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	verdict=$$(dv/verdict.sh $$log $$status $$name $$config $$seed $(DV_TESTS)); result=$${verdict%% *}; \
	echo "$$result $$name $$config $$seed $${seconds}s" > $@; \
	printf '%-5s %-28s %-5s seed %-4s %5ss\n' $$result $$name $$config $$seed $$seconds; \
	if [ $$result = FAIL ]; then \
	  [ "$$verdict" = FAIL ] || echo "      $${verdict#FAIL }"; \
	  grep -m 3 -E "^ERROR|%Error" $$log | cut -c 1-200 | sed 's/^/      /'; \
	fi

dv-results: $(DV_ORDER)

# A test whose configuration did not build has no result and counts as failed
dv-test:
	@rm -rf $(DV_BUILD)/results; mkdir -p $(DV_BUILD)/results $(DV_BUILD)/logs
	@$(MAKE) --no-print-directory -k -j $(DV_JOBS) dv-results || true
	@$(MAKE) --no-print-directory dv-summary

dv-summary:
	@passed=0; failed=0; \
	for test in $(DV_LIST); do \
	  set -- $$(cat $(DV_BUILD)/results/$$test.result 2>/dev/null || echo "FAIL $$test"); \
	  case $$1 in \
	    pass) passed=$$((passed + 1));; \
	    known) awk -v n=$$2 -v c=$$3 -v s=$$4 '$$1 == n && $$2 == c && $$3 == s { \
	             $$1 = $$2 = $$3 = $$4 = ""; sub(/^ +/, ""); print "known failure: " n " " c " seed " s ": " $$0 }' \
	             $(DV_TESTS);; \
	    *) failed=$$((failed + 1)); echo "failed: $$test";; \
	  esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Run times of the last run, for the order of the next one
dv-times:
	@{ cat $(DV_BUILD)/results/*.result 2>/dev/null | awk '{sub(/s$$/, "", $$5); print $$2, $$3, $$4, $$5}'; \
	  for result in $(UNIT_BUILD)/*/seconds; do \
	    [ -f $$result ] && echo "$$(basename $$(dirname $$result)) unit 1 $$(cat $$result)"; done; } | \
	  sort -k4,4nr > $(DV_TIMES)
	@echo "$$(wc -l < $(DV_TIMES)) run times written to $(DV_TIMES)"

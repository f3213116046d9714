# SymbiYosys proofs of small units, one sby task per line of formal/proofs.txt

FORMAL_BUILD   ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 240
FORMAL_JOBS    ?= $(call jobs,2)
SBY ?= sby
FORMAL_LIST := $(shell awk '!/^[ \t]*\#/ && NF >= 2 {print $$1 "." $$2}' formal/proofs.txt)
FORMAL_RESULTS := $(FORMAL_LIST:%=$(FORMAL_BUILD)/%.result)

.PHONY: formal formal-run

# An engine that times out, errors or leaves a property undecided fails the
# task. A row marked known gives the sby status it is known for in double
# quotes (known "FAIL", then the reason), and any other status fails.
$(FORMAL_BUILD)/%.result: formal/proofs.txt formal/*.sv formal/*.sby
	@set -- $(subst ., ,$*); unit=$$1; task=$$2; dir=$(abspath $(FORMAL_BUILD))/$$unit.$$task; \
	mkdir -p $(FORMAL_BUILD); rm -rf $$dir; start=$$(date +%s); \
	(cd formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir $$unit.sby $$task) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	status=$$(cat $$dir/status 2>/dev/null | head -n 1 | cut -d ' ' -f 1); \
	[ $$code -ne 124 ] || status=TIMEOUT; \
	kind=$$(awk '$$1 == "mode" {m = $$2} $$1 == "depth" {d = $$2} \
	  END {print (m == "bmc") ? "bmc depth " d : m}' $$dir/config.sby 2>/dev/null); \
	known=$$(awk -v u=$$unit -v t=$$task '$$1 == u && $$2 == t && $$3 == "known" \
	  {print (match($$4, /^"[A-Z]+"$$/) ? substr($$4, 2, length($$4) - 2) : "none")}' formal/proofs.txt); \
	if [ "$$status" = PASS ]; then result=pass; \
	elif [ -n "$$known" ] && [ "$$known" = "$$status" ] && [ $$code -ne 124 ]; then result=known; \
	else result=FAIL; fi; \
	echo "$$result $$unit $$task $${kind:-unknown mode} $${status:-no status} $${seconds}s" > $@; \
	cat $@

formal-run: $(FORMAL_RESULTS)

formal:
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) formal-run
	@passed=$$(cat $(FORMAL_RESULTS) | grep -c '^pass'); \
	known=$$(cat $(FORMAL_RESULTS) | grep -c '^known'); \
	failed=$$(cat $(FORMAL_RESULTS) | grep -c '^FAIL'); \
	echo "formal: $$passed passed, $$known known, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$(cat $(FORMAL_RESULTS) | wc -l) -eq $(words $(FORMAL_RESULTS)) ]

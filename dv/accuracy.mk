# Accuracy against the double-precision model: both acceptance cases at four error rates,
# in parallel, outside the per-landing CI. Rates are in parts per million.

ACCURACY_CASES    := gross_144 cluster_one_type
ACCURACY_PPM      := 1000 2000 4000 8000
ACCURACY_TRIALS   ?= 10000
ACCURACY_SEED     := acceptance
ACCURACY_SIM_SEED := 8201
ACCURACY_DIR      := $(BUILD)/accuracy
ACCURACY_RUNS     := $(foreach c,$(ACCURACY_CASES),$(foreach p,$(ACCURACY_PPM),$(c).$(p)))

acc_case = $(basename $(1))
acc_ppm  = $(subst .,,$(suffix $(1)))

# One case at one rate: BUILD/accuracy/CASE.PPM. The simulator runs these several times faster
# than the Verilator build of the testbench, and needs no separate build, so it runs them.
$(ACCURACY_DIR)/%.status:
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	$(call dv_sim,accuracy,$(ACCURACY_SIM_SEED),default) +ACC_CASE=$(call acc_case,$*) \
	  +ACC_RATE_PPM=$(call acc_ppm,$*) +ACC_TRIALS=$(ACCURACY_TRIALS) +ACC_SEED=$(ACCURACY_SEED) \
	  > $(ACCURACY_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED accuracy$$" $(ACCURACY_DIR)/$*.log; \
	then echo pass > $@; else echo fail > $@; fi; \
	echo "$* $$(cat $@) in $$(( $$(date +%s) - start )) s"

.PHONY: accuracy

accuracy:
	@rm -rf $(ACCURACY_DIR)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(JOBS) \
	  $(addprefix $(ACCURACY_DIR)/,$(addsuffix .status,$(ACCURACY_RUNS))) || true
	@failed=0; \
	for run in $(ACCURACY_RUNS); do \
	  log=$(ACCURACY_DIR)/$$run.log; \
	  lines=$$(grep -c '^ACCURACY ' $$log 2>/dev/null); \
	  if [ "$$lines" = 1 ]; then grep '^ACCURACY ' $$log; else echo "$$run: no result line"; fi; \
	  if [ "$$lines" != 1 ] || [ "$$(cat $(ACCURACY_DIR)/$$run.status 2>/dev/null)" != pass ]; then \
	    echo "FAILED $$run ($$log)"; failed=$$((failed + 1)); fi; \
	done; \
	echo "accuracy: $(words $(ACCURACY_RUNS)) runs of $(ACCURACY_TRIALS) trials, $$failed failed"; \
	[ $$failed -eq 0 ]

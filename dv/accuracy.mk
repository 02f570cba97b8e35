# Accuracy against the double-precision model on the three acceptance codes at four error
# rates, outside the per-landing CI. Rates are in parts per million. Every case and rate also
# runs on the build without the cluster engine, which gives the plain-BP column.

ACCURACY_CASES    := gross_144 cluster_one_type cluster_two_types
ACCURACY_PPM      := 1000 2000 4000 8000
ACCURACY_TRIALS   ?= 10000
ACCURACY_SEED     := acceptance
ACCURACY_SIM_SEED := 8201
ACCURACY_BUILDS   := default no_cluster
ACCURACY_DIR      := $(BUILD)/accuracy
ACCURACY_POINTS   := $(foreach c,$(ACCURACY_CASES),$(foreach p,$(ACCURACY_PPM),$(c).$(p)))
ACCURACY_RUNS     := $(foreach b,$(ACCURACY_BUILDS),$(addprefix $(b)/,$(ACCURACY_POINTS)))

acc_build = $(patsubst %/,%,$(dir $(1)))
acc_case  = $(basename $(notdir $(1)))
acc_ppm   = $(subst .,,$(suffix $(1)))

# One case at one rate on one build: BUILD/accuracy/BUILD/CASE.PPM. The simulator runs these
# several times faster than the Verilator build of the testbench, and needs no separate build,
# so it runs them.
$(ACCURACY_DIR)/%.status:
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	$(call dv_sim,accuracy,$(ACCURACY_SIM_SEED),$(call acc_build,$*)) +ACC_CASE=$(call acc_case,$*) \
	  +ACC_RATE_PPM=$(call acc_ppm,$*) +ACC_TRIALS=$(ACCURACY_TRIALS) +ACC_SEED=$(ACCURACY_SEED) \
	  > $(ACCURACY_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED accuracy$$" $(ACCURACY_DIR)/$*.log; \
	then echo pass > $@; else echo fail > $@; fi; \
	echo "$* $$(cat $@) in $$(( $$(date +%s) - start )) s"

.PHONY: accuracy

# Each point needs exactly one result line from each build. The table joins them, and a point
# fails when either run fails: a miss of the target, a result that differs from the
# fixed-point model, or a run that did not finish.
accuracy:
	@rm -rf $(ACCURACY_DIR)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(JOBS) \
	  $(addprefix $(ACCURACY_DIR)/,$(addsuffix .status,$(ACCURACY_RUNS))) || true
	@failed=0; \
	printf '%-20s %6s %6s %6s %6s %6s %6s %s\n' code p rtl fixed double plain "plain" target; \
	printf '%-20s %6s %6s %6s %6s %6s %6s %s\n' "" "" "" "" "" rtl model ""; \
	for point in $(ACCURACY_POINTS); do \
	  main=$(ACCURACY_DIR)/default/$$point.log; plain=$(ACCURACY_DIR)/no_cluster/$$point.log; \
	  if [ "$$(grep -c '^ACCURACY ' $$main 2>/dev/null)" != 1 ] || \
	     [ "$$(grep -c '^ACCURACY_PLAIN ' $$plain 2>/dev/null)" != 1 ]; then \
	    echo "FAILED $$point: no result line ($$main, $$plain)"; failed=$$((failed + 1)); continue; fi; \
	  grep '^ACCURACY ' $$main | awk -v plain="$$(grep '^ACCURACY_PLAIN ' $$plain)" \
	    '{ split(plain, q, " "); printf "%-20s %6s %6s %6s %6s %6s %6s %s\n", \
	       $$2, $$4, $$10, $$12, $$14, q[10], q[12], $$NF }'; \
	  for build in $(ACCURACY_BUILDS); do \
	    if [ "$$(cat $(ACCURACY_DIR)/$$build/$$point.status 2>/dev/null)" != pass ]; then \
	      echo "FAILED $$build/$$point ($(ACCURACY_DIR)/$$build/$$point.log)"; failed=$$((failed + 1)); fi; \
	  done; \
	done; \
	echo "accuracy: $(words $(ACCURACY_RUNS)) runs of $(ACCURACY_TRIALS) trials, $$failed failed"; \
	[ $$failed -eq 0 ]

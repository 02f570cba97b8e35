# Failures of the decoder alone and followed by the post-processor on the decoder's acceptance
# codes, outside CI. The decoder's fixed-point model decodes the error stream of make accuracy,
# and its soft records go to the post-processor's RTL at full size, whose every result must
# equal the post-processor's model. There is no target; the counts are reported as measured.

OSD_ACCURACY_CASES    := gross_144 cluster_one_type cluster_two_types
OSD_ACCURACY_PPM      := 1000 2000 4000 8000
OSD_ACCURACY_TRIALS   ?= 10000
OSD_ACCURACY_SEED     := acceptance
OSD_ACCURACY_SIM_SEED := 8301
OSD_ACCURACY_DIR      := $(BUILD)/osd_accuracy
OSD_ACCURACY_C        := $(MODEL_SRCS) dv/model/osd_accuracy.c

# SETTINGS
# K, lambda and the decoder build that feeds the post-processor. FORCE is 1 and every COST is 1
# in all of them, as in the acceptance configuration.
OSD_ACCURACY_SETTINGS ?= osd0 acceptance plain_acceptance
OSD_ACC_ARGS_osd0             := +ACC_K=0 +ACC_LAMBDA=0 +ACC_FEED=cluster
OSD_ACC_ARGS_acceptance       := +ACC_K=128 +ACC_LAMBDA=16 +ACC_FEED=cluster
OSD_ACC_ARGS_plain_acceptance := +ACC_K=128 +ACC_LAMBDA=16 +ACC_FEED=plain

OSD_ACCURACY_POINTS := $(foreach c,$(OSD_ACCURACY_CASES),$(foreach p,$(OSD_ACCURACY_PPM),$(c).$(p)))
OSD_ACCURACY_RUNS   := $(foreach s,$(OSD_ACCURACY_SETTINGS),$(addprefix $(s)/,$(OSD_ACCURACY_POINTS)))

osd_acc_setting = $(patsubst %/,%,$(dir $(1)))
osd_acc_case    = $(basename $(notdir $(1)))
osd_acc_ppm     = $(subst .,,$(suffix $(1)))

# One case at one rate under one setting: BUILD/osd_accuracy/SETTING/CASE.PPM
$(OSD_ACCURACY_DIR)/%.status:
	@mkdir -p $(@D)
	@$(TIMED) $(OSD_ACCURACY_DIR)/$*.time $(call osd_sim,accuracy,$(OSD_ACCURACY_SIM_SEED),osd) \
	  $(OSD_ACCURACY_C) $(call SIM_DEFINE,AJK_OSD_ACCURACY) +ACC_CASE=$(call osd_acc_case,$*) \
	  +ACC_RATE_PPM=$(call osd_acc_ppm,$*) +ACC_TRIALS=$(OSD_ACCURACY_TRIALS) \
	  +ACC_SEED=$(OSD_ACCURACY_SEED) $(OSD_ACC_ARGS_$(call osd_acc_setting,$*)) \
	  > $(OSD_ACCURACY_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED accuracy$$" $(OSD_ACCURACY_DIR)/$*.log; \
	then echo pass > $@; else echo fail > $@; fi; \
	echo "$* $$(cat $@) in $(call cpu_seconds,$(OSD_ACCURACY_DIR)/$*.time)"

.PHONY: osd-accuracy

# Each run needs exactly one result line. The decoder's own counts come from the same model
# and error stream in every run of a point, so they must agree across the settings. A point
# fails when a run fails: a result that differs from the model, or a run that did not finish.
osd-accuracy:
	@rm -rf $(OSD_ACCURACY_DIR)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(JOBS) \
	  $(addprefix $(OSD_ACCURACY_DIR)/,$(addsuffix .status,$(OSD_ACCURACY_RUNS))) || true
	@failed=0; \
	printf '%-20s %6s %8s' code p decoder; \
	for setting in $(OSD_ACCURACY_SETTINGS); do printf ' %16s' $$setting; done; \
	printf ' %8s\n' plain; \
	for point in $(OSD_ACCURACY_POINTS); do \
	  line=""; decoder=""; plain=""; p=""; bad=0; \
	  for setting in $(OSD_ACCURACY_SETTINGS); do \
	    log=$(OSD_ACCURACY_DIR)/$$setting/$$point.log; count=-; \
	    if [ "$$(cat $(OSD_ACCURACY_DIR)/$$setting/$$point.status 2>/dev/null)" != pass ]; then \
	      echo "FAILED $$setting/$$point ($$log)"; bad=1; fi; \
	    if [ "$$(grep -c '^OSD_ACCURACY ' $$log 2>/dev/null)" != 1 ]; then \
	      echo "FAILED $$setting/$$point: no result line ($$log)"; bad=1; \
	    else \
	      set -- $$(grep '^OSD_ACCURACY ' $$log); \
	      if [ "$$3" != p ] || [ "$${15}" != decoder ] || [ "$${17}" != plain ] || [ "$${19}" != osd ]; then \
	        echo "FAILED $$setting/$$point: result line does not parse ($$log)"; bad=1; \
	      else \
	        if [ -n "$$decoder" ] && { [ "$$decoder" != "$${16}" ] || [ "$$plain" != "$${18}" ]; }; then \
	          echo "FAILED $$point: the decoder's counts differ between settings"; bad=1; fi; \
	        p=$$4; decoder=$${16}; plain=$${18}; count=$${20}; \
	      fi; \
	    fi; \
	    line="$$line$$(printf ' %16s' $$count)"; \
	  done; \
	  failed=$$((failed + bad)); \
	  printf '%-20s %6s %8s%s %8s\n' $${point%.*} "$$p" "$$decoder" "$$line" "$$plain"; \
	done; \
	echo "osd-accuracy: $(words $(OSD_ACCURACY_RUNS)) runs of $(OSD_ACCURACY_TRIALS) trials," \
	  "$$failed points failed in $(call cpu_total,$(OSD_ACCURACY_DIR))"; \
	[ $$failed -eq 0 ]

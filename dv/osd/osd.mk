# Post-processor: lint, structural check and tests of ajk_osd_top.

OSD_RTL_F  := rtl/ajk_osd.f
OSD_TOP    := ajk_osd_top
OSD_BUILDS := osd osd_small
OSD_PARAMS_osd       :=
# the reduced sizes of the formal proofs and the layout
OSD_PARAMS_osd_small := -GMAX_ROWS=16 -GMAX_COLS=32 -GMAX_SINGLES=8 -GMAX_LAMBDA=4

.PHONY: osd-lint osd-elab

lint: osd-lint
elab: osd-elab

osd-lint:
	@$(MAKE) --no-print-directory -f Makefile -j$(JOBS) $(addprefix osd-lint-verilator-,$(OSD_BUILDS)) \
	  $(addprefix osd-lint-slang-,$(OSD_BUILDS))
	@echo "lint: Verilator and slang clean on $(OSD_BUILDS)"

osd-lint-verilator-%:
	@verilator --lint-only -Wall -Irtl/include rtl/lint_waivers.vlt -f $(OSD_RTL_F) --top-module $(OSD_TOP) \
	  $(OSD_PARAMS_$*) && echo "lint verilator $*: clean"

osd-lint-slang-%:
	@slang -Irtl/include -f $(OSD_RTL_F) --top $(OSD_TOP) $(OSD_PARAMS_$*) -Wextra -Werror -q && \
	  echo "lint slang $*: clean"

osd-elab:
	@$(MAKE) --no-print-directory -f Makefile -j$(JOBS) $(addprefix osd-elab-,$(OSD_BUILDS))

osd-elab-%:
	@mkdir -p $(BUILD)/elab
	@$(call ELAB_CHECK,$(OSD_TOP),$(OSD_RTL_F)) $(OSD_PARAMS_$*) > $(BUILD)/elab/elab_$*.log 2>&1; \
	  status=$$?; tail -n 20 $(BUILD)/elab/elab_$*.log; \
	  if [ $$status -eq 0 ]; then echo "elab $*: no latch, loop, undriven or multiply driven net"; fi; \
	  exit $$status

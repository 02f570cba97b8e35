# GATE-LEVEL SIMULATION
# Each block is synthesized with the RAM wrapper kept as a black box, so the
# arrays run as the wrapper's behavioural model, because the platform's RAM
# macros come without simulation models. The block's own testbench then runs
# on the netlist from unknown values with the kit's cell models and no timing.
# Its port checker fails the run when a control output is unknown in any cycle
# after reset ends.
GL_TOPS       ?= ajk_top ajk_osd_top
GL_DIR         = $(BUILD)/gl
GL_MODEL_DIR   = $(ASAP7_DIR)/verilog/stdcell
GL_RVT_MODELS  = $(wildcard $(GL_MODEL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)

# decoder
GL_TEST_ajk_top      ?= decode_gross
GL_SEED_ajk_top      ?= $(DV_SEED_$(GL_TEST_ajk_top).base)
GL_TB_ajk_top         = -f $(DV_TB_F) $(DV_MODEL_C) --top tb
GL_PARAMS_ajk_top     = parameter integer LANES = 121, parameter integer CLUSTER_ENABLE = 1, \
                        parameter integer SOFT_OUTPUT_ENABLE = 1, parameter integer CLU_ENGINES = 3

# post-processor
GL_TEST_ajk_osd_top  ?= decode_cases
GL_SEED_ajk_osd_top  ?= $(OSD_SEED_$(GL_TEST_ajk_osd_top).base)
GL_TB_ajk_osd_top     = -f $(OSD_TB_F) $(OSD_MODEL_C) --top tb_osd
GL_PARAMS_ajk_osd_top = parameter integer MAX_ROWS = 144, parameter integer MAX_COLS = 288, \
                        parameter integer MAX_SINGLES = 128, parameter integer MAX_LAMBDA = 16

.PHONY: gl

# Every block is tried, and the target fails afterwards if any one failed.
gl:
	@failed=""; for top in $(GL_TOPS); do \
	  $(MAKE) --no-print-directory gl-synth-$$top && $(MAKE) --no-print-directory gl-sim-$$top || \
	    failed="$$failed $$top"; \
	done; \
	if [ -n "$$failed" ]; then echo "gl: failed on$$failed"; exit 1; fi; \
	echo "gl: passed on $(GL_TOPS)"

gl-synth-%:
	@mkdir -p $(GL_DIR)/$*
	@$(TIMED) $(GL_DIR)/$*/synth.time $(MAKE) --no-print-directory synth SYNTH_TOP=$* \
	  SYNTH_DIR=$(GL_DIR)/$*/synth SYNTH_BLACKBOX=ajk_ram_sp
	@echo "gl: synthesis of $* in $(call cpu_seconds,$(GL_DIR)/$*/synth.time)"

# The kit ships models of its regular cells only. The low and super-low
# threshold copies are the same logic under other names, so they are made by
# renaming the cells. Their table primitives are shared, and the include
# guards of the models keep them defined once. The testbench sets the top's
# parameters, which the netlist lacks, so its module header gets them back
# with the values it was built for.
gl-sim-%:
	@test -f $(GL_DIR)/$*/synth/$*.v || { echo "gl: no netlist of $*"; exit 1; }
	@test -n "$(GL_RVT_MODELS)" || { echo "gl: no cell models in $(GL_MODEL_DIR)"; exit 1; }
	@test -n "$(GL_TEST_$*)" && test -n "$(GL_SEED_$*)" && test -n "$(GL_PARAMS_$*)" || \
	  { echo "gl: no test, seed or parameters for $*"; exit 1; }
	@rm -rf $(GL_DIR)/$*/cells
	@mkdir -p $(GL_DIR)/$*/cells
	@cp $(GL_RVT_MODELS) $(GL_DIR)/$*/cells/
	@for vt in L SL; do for model in $(GL_RVT_MODELS); do \
	  sed -e "s/_75t_R\b/_75t_$$vt/g" $$model \
	    > $(GL_DIR)/$*/cells/$$vt.$$(basename $$model); \
	done; done
	@sed -e '0,/^module $* *(/s//module $* #($(strip $(GL_PARAMS_$*))) (/' \
	  $(GL_DIR)/$*/synth/$*.v > $(GL_DIR)/$*/$*.v
	@grep -q '^module $* #(parameter integer' $(GL_DIR)/$*/$*.v || \
	  { echo "gl: module header of $* not found in the netlist"; exit 1; }
	@echo "gl: $(GL_TEST_$*) on the netlist of $* from unknown values, log in $(GL_DIR)/$*/$(GL_TEST_$*).log"
	@set -o pipefail; $(TIMED) $(GL_DIR)/$*/sim.time \
	  $(SIM) -nospecify $(GL_DIR)/$*/$*.v rtl/ajk_ram_sp.v $(GL_DIR)/$*/cells/*.v \
	  $(GL_TB_$*) -Idv/model --seed $(GL_SEED_$*) +TEST=$(GL_TEST_$*) \
	  > $(GL_DIR)/$*/$(GL_TEST_$*).log 2>&1; status=$$?; tail -n 5 $(GL_DIR)/$*/$(GL_TEST_$*).log; \
	  if [ $$status -eq 0 ] && grep -q "^TEST PASSED $(GL_TEST_$*)$$" $(GL_DIR)/$*/$(GL_TEST_$*).log; \
	  then echo "gl: $(GL_TEST_$*) passed on the netlist of $* in $(call cpu_seconds,$(GL_DIR)/$*/sim.time)"; \
	  else echo "gl: $(GL_TEST_$*) failed on the netlist of $*"; exit 1; fi

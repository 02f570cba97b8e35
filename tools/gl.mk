# GATE-LEVEL SIMULATION
# The full block is synthesized with the RAM wrapper kept as a black box, so
# the arrays run as the wrapper's behavioural model, because the platform's
# RAM macros come without simulation models. The testbench then runs on the
# netlist from unknown values with the kit's cell models and no timing.
GL_TOP        = ajk_top
GL_DIR        = $(BUILD)/gl
GL_TEST      ?= decode_gross
GL_SEED      ?= 2101
GL_MODEL_DIR  = $(ASAP7_DIR)/verilog/stdcell
GL_RVT_MODELS = $(wildcard $(GL_MODEL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)

.PHONY: gl gl-synth gl-sim

gl:
	$(MAKE) --no-print-directory gl-synth
	$(MAKE) --no-print-directory gl-sim

gl-synth:
	$(MAKE) --no-print-directory synth SYNTH_TOP=$(GL_TOP) SYNTH_DIR=$(GL_DIR)/synth \
	  SYNTH_BLACKBOX=ajk_ram_sp

# The kit ships models of its regular cells only. The low and super-low
# threshold copies are the same logic under other names, so they are made by
# renaming the cells. Their table primitives are shared, and the include
# guards of the models keep them defined once. The
# testbench sets the top's parameters, which the netlist lacks, so its
# module header gets them back with the values it was built for.
gl-sim:
	@test -f $(GL_DIR)/synth/$(GL_TOP).v || { echo "gl: no netlist"; exit 1; }
	@test -n "$(GL_RVT_MODELS)" || { echo "gl: no cell models in $(GL_MODEL_DIR)"; exit 1; }
	@mkdir -p $(GL_DIR)/cells
	@cp $(GL_RVT_MODELS) $(GL_DIR)/cells/
	@for vt in L SL; do for model in $(GL_RVT_MODELS); do \
	  sed -e "s/_75t_R\b/_75t_$$vt/g" $$model \
	    > $(GL_DIR)/cells/$$vt.$$(basename $$model); \
	done; done
	@sed -e '0,/^module $(GL_TOP) *(/s//module $(GL_TOP) #(parameter integer LANES = 121, parameter integer CLUSTER_ENABLE = 1, parameter integer SOFT_OUTPUT_ENABLE = 1, parameter integer CLU_ENGINES = 3) (/' \
	  $(GL_DIR)/synth/$(GL_TOP).v > $(GL_DIR)/$(GL_TOP).v
	@grep -q '^module $(GL_TOP) #(parameter integer LANES' $(GL_DIR)/$(GL_TOP).v || \
	  { echo "gl: module header of $(GL_TOP) not found in the netlist"; exit 1; }
	@echo "gl: $(GL_TEST) on the netlist, log in $(GL_DIR)/$(GL_TEST).log"
	@set -o pipefail; $(SIM) -nospecify $(GL_DIR)/$(GL_TOP).v rtl/ajk_ram_sp.v $(GL_DIR)/cells/*.v \
	  -f $(DV_TB_F) $(DV_MODEL_C) -Idv/model --top tb --seed $(GL_SEED) +TEST=$(GL_TEST) \
	  > $(GL_DIR)/$(GL_TEST).log 2>&1; status=$$?; tail -n 5 $(GL_DIR)/$(GL_TEST).log; \
	  if [ $$status -eq 0 ] && grep -q "^TEST PASSED $(GL_TEST)$$" $(GL_DIR)/$(GL_TEST).log; \
	  then echo "gl: $(GL_TEST) passed on the netlist"; else echo "gl: $(GL_TEST) failed on the netlist"; exit 1; fi

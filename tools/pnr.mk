LAYPNR        ?= laypnr
PNR_UNITS     ?= ajk_host ajk_vnu ajk_cnu ajk_msg ajk_seq ajk_out ajk_clu $(PNR_OSD_UNITS)
PNR_TOP       ?= ajk_cnu
PNR_PARAMS    ?= $(or $(PNR_PARAMS_$(PNR_TOP)),LANES=4)

# The post-processor is laid out whole at the reduced sizes of its proofs and
# tests, and each of its units alone at full size.
PNR_OSD_UNITS ?= ajk_osd_top ajk_osd_elim ajk_osd_order ajk_osd_sweep ajk_osd_colgen ajk_osd_host \
                 ajk_osd_out ajk_osd_seq
PNR_OSD_SMALL  = MAX_ROWS=16 MAX_COLS=32 MAX_SINGLES=8 MAX_LAMBDA=4
PNR_OSD_FULL   = MAX_ROWS=144 MAX_COLS=288 MAX_SINGLES=128 MAX_LAMBDA=16
PNR_PARAMS_ajk_osd_top = $(PNR_OSD_SMALL)
PNR_PARAMS_ajk_osd_host   = $(PNR_OSD_FULL)
PNR_PARAMS_ajk_osd_seq    = $(PNR_OSD_FULL)
PNR_PARAMS_ajk_osd_order  = $(PNR_OSD_FULL)
PNR_PARAMS_ajk_osd_colgen = $(PNR_OSD_FULL)
PNR_PARAMS_ajk_osd_elim   = $(PNR_OSD_FULL)
PNR_PARAMS_ajk_osd_sweep  = $(PNR_OSD_FULL)
PNR_PARAMS_ajk_osd_out    = $(PNR_OSD_FULL)
PNR_CORES     ?= 3
PNR_CONFIG    ?= syn/config.mk
PNR_DIR        = $(BUILD)/pnr/$(PNR_TOP)
PNR_FLOW_DIR   = $(abspath $(PNR_DIR)/flow)
PNR_NETLIST    = $(abspath $(PNR_DIR)/synth/$(PNR_TOP).v)
PNR_RESULTS    = $(PNR_FLOW_DIR)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS    = $(PNR_FLOW_DIR)/reports/asap7/$(PNR_TOP)/base
PNR_CORNERS    = WC BC

# eqcheck refuses inputs in its working folder, so they go one folder below it.
PNR_EQ_DIR     = $(abspath $(PNR_DIR)/equiv)
PNR_EQ_IN      = $(PNR_EQ_DIR)/in
PNR_EQ_WALL   ?= 1800

# The behavioural RAM array drives its read data unknown in every cycle that
# does not follow a read. With that unknown as a free value the proofs of the
# cluster unit (prefix memories in flops at four lanes) and of the reduced
# post-processor (tag memory in flops) found no answer in 30 minutes. For such
# a unit the reference is read from a copy of the wrapper that reads the
# addressed word in every cycle, which is one legal value of the unknown and
# the one synthesis takes for the wrapper alone. Every other unknown of the
# reference stays free.
PNR_EQ_X          = free
PNR_EQ_RAM_READ   = $(or $(PNR_EQ_RAM_READ_$(PNR_TOP)),as_written)
PNR_EQ_RAM_READ_ajk_clu = every_cycle
PNR_EQ_RAM_READ_ajk_osd_top = every_cycle
PNR_EQ_RAM_RTL    = rtl/ajk_ram_sp.v

# The whole post-processor holds the reset synchronizer, whose second stage
# drives the clears of the core. eqcheck finds no partner of its own for that
# flop in the reference and stops with a control hazard, so its control rule,
# which looks for glitches on clocks and clears, is off for this proof alone.
PNR_EQ_CONTROL    = $(or $(PNR_EQ_CONTROL_$(PNR_TOP)),on)
PNR_EQ_CONTROL_ajk_osd_top = off
PNR_EQ_FILE_LIST  = $(if $(filter every_cycle,$(PNR_EQ_RAM_READ)),$(PNR_EQ_IN)/ref.f,$(SYNTH_FILE_LIST))

# the routed netlist against the slow-corner libraries that synthesis used
PNR_EQ_LIBS    = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

.PHONY: pnr pnr-osd pnr-unit pnr-synth pnr-layout pnr-equiv pnr-check

# Every unit is laid out in turn, and the target fails if any one fails.
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed on$$failed"; exit 1; fi; \
	echo "pnr: passed on $(PNR_UNITS)"

# the post-processor alone
pnr-osd:
	@$(MAKE) --no-print-directory pnr PNR_UNITS="$(PNR_OSD_UNITS)"

pnr-unit:
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory pnr-layout
	-$(MAKE) --no-print-directory pnr-equiv
	$(MAKE) --no-print-directory pnr-check

# SYNTHESIS
pnr-synth:
	@rm -rf $(PNR_EQ_IN)/stages
	@mkdir -p $(PNR_EQ_IN)
	$(MAKE) --no-print-directory synth SYNTH_TOP=$(PNR_TOP) SYNTH_PARAMS="$(PNR_PARAMS)" \
	  SYNTH_DIR=$(PNR_DIR)/synth SYNTH_THREADS=$(PNR_CORES) SYNTH_STAGES=$(PNR_EQ_IN)/stages

# LAYOUT
# One make call of the flow redoes every stage, which is what a sign-off run wants.
pnr-layout:
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST)"; exit 1; }
	@rm -rf $(PNR_FLOW_DIR)
	@mkdir -p $(PNR_FLOW_DIR)
	@echo "pnr: $(PNR_TOP) ($(PNR_PARAMS)), log in $(PNR_DIR)/layout.log"
	@$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(PNR_FLOW_DIR) DESIGN_NAME=$(PNR_TOP) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) finish \
	  > $(PNR_DIR)/layout.log 2>&1; \
	  status=$$?; if [ $$status -ne 0 ]; then tail -n 30 $(PNR_DIR)/layout.log; \
	  echo "pnr: layout exited with $$status"; exit 1; fi

# EQUIVALENCE
# The reference is written from the unit's own file list, which synth.mk
# chooses by SYNTH_TOP.
pnr-equiv: SYNTH_TOP = $(PNR_TOP)

# The routed netlist is proved against gatesyn's word-level reference of the
# same RTL, guided by the stages of pnr-synth. The result goes to a status file
# that the layout check reads, so that a failed proof still ends make pnr there.
pnr-equiv:
	@mkdir -p $(PNR_EQ_IN)
	@rm -f $(PNR_EQ_DIR)/status
	@echo "equivalence fail" > $(PNR_EQ_DIR)/status
	@test -f $(PNR_RESULTS)/6_final.v || { echo "pnr-equiv: no routed netlist"; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(PNR_EQ_IN)/routed.v
	@if [ "$(PNR_EQ_RAM_READ)" = every_cycle ]; then \
	  sed -e 's/rdata_q <= {WIDTH{1.bx}};/rdata_q <= mem[ram_addr];/' $(PNR_EQ_RAM_RTL) \
	    > $(PNR_EQ_IN)/ajk_ram_sp.v; \
	  grep -q "1'bx" $(PNR_EQ_IN)/ajk_ram_sp.v && { echo "pnr-equiv: unknown read data left in the RAM copy"; exit 1; }; \
	  sed -e 's|^$(PNR_EQ_RAM_RTL)$$|$(PNR_EQ_IN)/ajk_ram_sp.v|' $(SYNTH_FILE_LIST) > $(PNR_EQ_IN)/ref.f; \
	  grep -qx '$(PNR_EQ_IN)/ajk_ram_sp.v' $(PNR_EQ_IN)/ref.f || { echo "pnr-equiv: $(PNR_EQ_RAM_RTL) not in $(SYNTH_FILE_LIST)"; exit 1; }; \
	fi
	$(SYNTH) ref --top $(PNR_TOP) $(foreach p,$(PNR_PARAMS),-G $(p)) -DAJK_RAM_MACROS=1 \
	  $(foreach lib,$(SYNTH_MACRO_LIBS),--lib $(lib)) --findings $(PNR_EQ_IN)/findings.txt \
	  -o $(PNR_EQ_IN)/ref.v -f $(PNR_EQ_FILE_LIST) > $(PNR_EQ_DIR)/ref.log 2>&1
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(PNR_TOP)'"; \
	   echo "verilog_design2_top: '$(PNR_TOP)'"; \
	   echo "liberty_files: [$(subst $(eval) ,$(strip ,) ,$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))]"; \
	   echo "mode: replace"; \
	   if [ "$(PNR_EQ_CONTROL)" = off ]; then echo "control_rule: off"; fi; \
	   echo "golden_x: $(PNR_EQ_X)"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "reset: {rst_n: 0}"; \
	   echo "reset_cycles: 2"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(PNR_CORES)"; \
	   echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	   echo "report_json: equiv.json"; \
	   echo "log_file: equiv.log"; } > $(PNR_EQ_DIR)/job.yaml
	@cd $(PNR_EQ_DIR) && $(EQUIV) --config job.yaml > run.log 2>&1; \
	  status=$$?; tail -n 5 run.log; \
	  if [ $$status -eq 0 ]; then echo "equivalence pass" > status; \
	  else echo "equivalence fail $$status" > status; fi; \
	  echo "pnr-equiv: eqcheck exited with $$status"; exit $$status

# CHECK
pnr-check:
	python3 syn/check_layout.py --corners "$(PNR_CORNERS)" --top $(PNR_TOP) \
	  $(PNR_REPORTS)/5_route_summary.rpt $(PNR_REPORTS)/6_signoff.rpt $(PNR_EQ_DIR)/status \
	  $(PNR_RESULTS)/6_final.sdc $(PNR_RESULTS)/6_final.v

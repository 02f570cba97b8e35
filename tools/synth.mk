# Synthesis with gatesyn at the ASAP7 slow corner: make synth [SYNTH_TOP=unit].

ASAP7_DIR        ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR    := $(ASAP7_DIR)/lib/NLDM
SYNTH_VTS        ?= RVT LVT SLVT
SYNTH_TOP        ?= ajk_top
# the post-processor's units have a file list of their own
SYNTH_FILE_LIST  ?= $(if $(filter ajk_osd_%,$(SYNTH_TOP)),rtl/ajk_osd.f,rtl/ajk.f)
SYNTH_SDC        ?= syn/ajk.sdc
SYNTH_DIR        ?= $(BUILD)/synth/$(SYNTH_TOP)
SYNTH_THREADS    ?= $(JOBS)
SYNTH_PARAMS     ?=
SYNTH_STAGES     ?=
SYNTH_BLACKBOX   ?=
# Share of the period that synthesis builds for under its layout estimate. At the
# full period it trades all spare time for area and leaves paths 200 to 270 ps
# short before buffering; at 0.85 the netlist meets the clock before buffering
# too, for about 0.6 % more area.
SYNTH_AIM        ?= 0.85

# slow corner of every threshold voltage, the primary one first
SYNTH_CELL_LIBS   = $(foreach vt,$(SYNTH_VTS), \
                      $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_$(vt)_SS_nldm_220123.lib \
                      $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_$(vt)_SS_nldm_220122.lib.gz \
                      $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_$(vt)_SS_nldm_211120.lib.gz \
                      $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_$(vt)_SS_nldm_211120.lib.gz \
                      $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_$(vt)_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS  = $(ASAP7_LIB_DIR)/fakeram7_256x256.lib $(ASAP7_LIB_DIR)/fakeram7_64x256.lib
# the platform's own list of cells that layout does not take
SYNTH_DONT_USE    = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_DIR)
	@for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(SYNTH_SDC) $(SYNTH_FILE_LIST); do \
	  test -f $$lib || { echo "synth: missing $$lib"; exit 1; }; \
	done
	@echo "synth: $(SYNTH_TOP) from $(SYNTH_FILE_LIST), log in $(SYNTH_DIR)/synth.log"
	@SYNTH_TOP=$(SYNTH_TOP) SYNTH_FILE_LIST=$(SYNTH_FILE_LIST) SYNTH_SDC=$(SYNTH_SDC) \
	SYNTH_OUT_DIR=$(SYNTH_DIR) SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_LIBS="$(strip $(SYNTH_CELL_LIBS))" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_DEFINES="AJK_RAM_MACROS=1" SYNTH_PARAMS="$(SYNTH_PARAMS)" \
	SYNTH_STAGES="$(SYNTH_STAGES)" SYNTH_BLACKBOX="$(SYNTH_BLACKBOX)" SYNTH_AIM="$(SYNTH_AIM)" \
	  $(SYNTH) --run-record $(SYNTH_DIR)/run.json tools/synth.tcl > $(SYNTH_DIR)/synth.log 2>&1; \
	  status=$$?; if [ $$status -ne 0 ]; then tail -n 20 $(SYNTH_DIR)/synth.log; \
	  echo "synth: synthesis exited with $$status"; exit 1; fi
	@awk -f tools/synth_summary.awk $(SYNTH_DIR)/synth.log | tee $(SYNTH_DIR)/summary.txt; \
	  exit $${PIPESTATUS[0]}

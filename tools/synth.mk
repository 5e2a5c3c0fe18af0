# Synthesis of one unit alone at the slow corner

SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_UNIT_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CELL_LIBS)) \
  $(SYNTH_LIB_DIR)/fakeram7_64x256.lib $(SYNTH_LIB_DIR)/fakeram7_256x256.lib \
  $(SYNTH_LIB_DIR)/fakeregfile_64x64.lib
SYNTH_UNIT_SDC ?= syn/unit.sdc
SYNTH_UNIT_DIR = $(BUILD)/synth/$(UNIT)
UNIT_PARAMS ?= -

# Units built without the rewrites that eqcheck finds hardest to prove. The
# sums of the walker's entry budget stayed undecided after the default ones.
SYNTH_PROVABLE_UNITS ?= ume_walker
SYNTH_UNIT_REWRITES = $(if $(filter $(UNIT),$(SYNTH_PROVABLE_UNITS)),provable,all)

.PHONY: synth-unit

# make synth-unit UNIT=<module> [UNIT_PARAMS=NAME=VALUE,...]
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>"; exit 1; }
	@mkdir -p $(SYNTH_UNIT_DIR)
	@echo "synth-unit: $(UNIT) ($(UNIT_PARAMS), $(SYNTH_UNIT_REWRITES) rewrites) at the slow corner, log in $(SYNTH_UNIT_DIR)/synth.log"
	@$(SYNTH) tools/synth_unit.tcl $(UNIT) $(RTL_F) $(SYNTH_UNIT_SDC) $(SYNTH_UNIT_DIR) $(JOBS) \
	  $(UNIT_PARAMS) $(SYNTH_UNIT_REWRITES) $(SYNTH_UNIT_LIBS) > $(SYNTH_UNIT_DIR)/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_UNIT_DIR)/synth.log; echo "synth-unit: $(UNIT) failed"; exit 1; }
	@grep -q '^Startpoint\|^ *slack' $(SYNTH_UNIT_DIR)/synth.log \
	  || { echo "synth-unit: no timing report in $(SYNTH_UNIT_DIR)/synth.log"; exit 1; }
	@slack=$$(sed -n 's/^unit worst slack \([-0-9.]*\)$$/\1/p' $(SYNTH_UNIT_DIR)/synth.log); \
	  test -n "$$slack" || { echo "synth-unit: no worst slack in $(SYNTH_UNIT_DIR)/synth.log"; exit 1; }; \
	  echo "synth-unit: $(UNIT) worst slack $$slack ps at $$(sed -n 's/^set clock_period \([0-9]*\)/\1/p' $(SYNTH_UNIT_SDC)) ps"

# Synthesis of the whole engine at the slow corner

SYNTH_TOP := ume_top
SYNTH_TOP_SDC ?= syn/ume_top.sdc
SYNTH_TOP_DIR = $(BUILD)/synth/$(SYNTH_TOP)

.PHONY: synth

# make synth: summary on the terminal, log and reports in the build folder
synth:
	@mkdir -p $(SYNTH_TOP_DIR)
	@echo "synth: $(SYNTH_TOP) at the slow corner, log in $(SYNTH_TOP_DIR)/synth.log"
	@set -o pipefail; status=0; \
	  $(SYNTH) tools/synth_top.tcl $(SYNTH_TOP) $(RTL_F) $(SYNTH_TOP_SDC) $(SYNTH_TOP_DIR) $(JOBS) \
	    $(SYNTH_UNIT_LIBS) 2>&1 | tee $(SYNTH_TOP_DIR)/synth.log | grep --line-buffered '^synth:' \
	    || status=1; \
	  sed -n 's/^Note: \[FLOW-040\] /synth: estimate of the layout: /p' $(SYNTH_TOP_DIR)/synth.log \
	    | grep . || { echo "synth: no layout estimate in the log"; status=1; }; \
	  if [ $$status -ne 0 ]; then \
	    grep -q '^synth: FAILED' $(SYNTH_TOP_DIR)/synth.log || tail -20 $(SYNTH_TOP_DIR)/synth.log; \
	    echo "synth: $(SYNTH_TOP) failed"; exit 1; \
	  fi

# Layout under OpenROAD-flow-scripts, with the router standing in for openroad

PNR_EXE := $(shell command -v $(ROUTE))
PNR_TOP ?= ume_top
PNR_NETLIST ?= $(BUILD)/synth/$(PNR_TOP)/$(PNR_TOP).v
PNR_WORK = $(CURDIR)/$(BUILD)/pnr/$(PNR_TOP)
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(PNR_TOP)/base
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_CORES ?= $(JOBS)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(PNR_TOP) \
  PNR_NETLIST=$(abspath $(PNR_NETLIST)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

# Go on from the last finished stage. The flow redoes every stage after a copied
# netlist unless make is told that the copy is old.
ifeq ($(PNR_RESUME),1)
PNR_FLOW += -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc
endif

.PHONY: pnr-layout pnr-report

# make pnr-layout [PNR_TOP=<module> PNR_NETLIST=<file>]
pnr-layout:
	@test -n "$(PNR_EXE)" || { echo "pnr: $(ROUTE) not found"; exit 1; }
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run synthesis first"; exit 1; }
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@echo "pnr: $(PNR_TOP) from $(PNR_NETLIST) on $(PNR_CORES) cores, log in $(PNR_WORK)/flow.log"
	@start=$$SECONDS; \
	  { $(PNR_FLOW) finish 2>&1; echo $$? > $(PNR_WORK)/flow.status; } | tee $(PNR_WORK)/flow.log \
	    | grep --line-buffered -E '^(Running|\[ERROR|Error)' | sed -u 's/^/pnr: /'; \
	  if [ "$$(cat $(PNR_WORK)/flow.status)" != 0 ]; then \
	    tail -30 $(PNR_WORK)/flow.log; echo "pnr: $(PNR_TOP) layout failed"; exit 1; fi; \
	  echo "pnr: $(PNR_TOP) layout took $$(( (SECONDS - start) / 60 )) min"

# Read the figures back from the flow's reports
pnr-report:
	@$(PYTHON) pnr/report.py $(PNR_REPORTS) $(PNR_TOP)

# Equivalence of a routed netlist to its RTL

EQUIV_TOP ?= $(PNR_TOP)
EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v
# The stages of make synth-unit, or the stages and hints of make synth
EQUIV_HINTS ?= $(firstword $(wildcard $(BUILD)/synth/$(EQUIV_TOP)/stages $(BUILD)/synth/$(EQUIV_TOP)/hints))
EQUIV_WORK = $(CURDIR)/$(BUILD)/equiv/$(EQUIV_TOP)
EQUIV_BUDGET ?= 3600
# Resets held low at the start of the proof. The whole design was proved only
# with both named; the units are proved without.
EQUIV_RESETS ?= $(if $(filter ume_top,$(EQUIV_TOP)),i_rst_n i_warm_rst_n)
EQUIV_RESET_CYCLES ?= 2
EQUIV_LIBS = $(SYNTH_UNIT_LIBS)

# Units whose reference holds no unknown value; gatesyn ref finding one fails
# the check instead of giving the job golden_x: dont_care
EQUIV_X_FREE_UNITS ?= ume_walker

.PHONY: equiv

# make equiv [PNR_TOP=<module>] [EQUIV_NETLIST=<file>]
equiv:
	@test -s $(EQUIV_NETLIST) || { echo "equiv: no netlist $(EQUIV_NETLIST)"; exit 1; }
	@rm -rf $(EQUIV_WORK) && mkdir -p $(EQUIV_WORK)/in
	@cp $(EQUIV_NETLIST) $(EQUIV_WORK)/in/net.v
	@echo "equiv: writing the reference of $(EQUIV_TOP)"
	@$(SYNTH) ref --top $(EQUIV_TOP) -D UME_ASAP7_CELLS $(addprefix --lib ,$(EQUIV_LIBS)) \
	  --findings $(EQUIV_WORK)/in/findings.txt -o $(EQUIV_WORK)/in/ref.v $(RTL_SRCS) \
	  > $(EQUIV_WORK)/ref.log 2>&1 || { tail -20 $(EQUIV_WORK)/ref.log; echo "equiv: no reference"; exit 1; }
	@if [ -n "$(EQUIV_HINTS)" ]; then cp -r $(EQUIV_HINTS) $(EQUIV_WORK)/in/hints; fi
	@x_rule=free; \
	  if grep -q -E '^(x|undriven|full_case|parallel_case)\b' $(EQUIV_WORK)/in/findings.txt; then \
	    if echo " $(EQUIV_X_FREE_UNITS) " | grep -q " $(EQUIV_TOP) "; then \
	      grep -E '^(x|undriven|full_case|parallel_case)\b' $(EQUIV_WORK)/in/findings.txt | sed 's/^/equiv: /'; \
	      echo "equiv: $(EQUIV_TOP) must prove without don't-care values"; exit 1; fi; \
	    x_rule=dont_care; fi; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$(EQUIV_TOP)'"; \
	    echo "verilog_design2_top: '$(EQUIV_TOP)'"; \
	    echo "liberty_files: [$$(echo $(abspath $(EQUIV_LIBS)) | sed 's/\([^ ]*\)/'"'"'\1'"'"'/g; s/ /, /g')]"; \
	    echo "mode: replace"; \
	    echo "golden_x: $$x_rule"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['i_clk']"; \
	    echo "report_json: 'report.json'"; \
	    echo "log_file: 'eqcheck.log'"; \
	    echo "threads: $(JOBS)"; \
	    echo "budget_wall_s: $(EQUIV_BUDGET)"; \
	    if [ -n "$(strip $(EQUIV_RESETS))" ]; then \
	      echo "reset: {$$(printf '%s: 0, ' $(EQUIV_RESETS) | sed 's/, $$//')}"; \
	      echo "reset_cycles: $(EQUIV_RESET_CYCLES)"; fi; \
	    if [ -d $(EQUIV_WORK)/in/hints ]; then echo "hints: ['in/hints']"; fi; \
	    if grep -q -s 'clock_gates: as_enables' $(EQUIV_WORK)/in/hints/hints.lec; then \
	      echo "clock_gates: as_enables"; fi; \
	  } > $(EQUIV_WORK)/job.yaml
	@echo "equiv: proving $(EQUIV_NETLIST) against the RTL of $(EQUIV_TOP), log in $(EQUIV_WORK)/eqcheck.log"
	@cd $(EQUIV_WORK) && start=$$SECONDS; $(EQUIV) --config job.yaml > run.log 2>&1; status=$$?; \
	  tail -5 run.log | sed 's/^/equiv: /'; \
	  if [ $$status -ne 0 ]; then echo "equiv: $(EQUIV_TOP) FAILED with exit $$status"; exit 1; fi; \
	  echo "equiv: $(EQUIV_TOP) equivalent ($$(( SECONDS - start )) s)"

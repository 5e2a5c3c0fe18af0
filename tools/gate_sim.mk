# Synthesized netlist in the simulator, with the kit's cell models

GATE_NETLIST ?= $(BUILD)/synth/ume_top/ume_top.v
GATE_TEST ?= top_bringup
GATE_SEED ?= 1
GATE_WORK = $(BUILD)/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_SIM = $(SIM) $(SIM_FLAGS) -nospecify $(GATE_CELLS) $(GATE_NETLIST)

# Start the test's flops at seeded random values. Give GATE_TEST_INIT= to start
# them unknown, which also catches control state that is read before it is reset.
GATE_TEST_INIT ?= -initreg random:$(GATE_SEED)

.PHONY: gate-sim gate-sim-test gate-sim-reset

gate-sim: gate-sim-test gate-sim-reset

# One top-level test on the netlist, in one-channel and in two-channel mode
GATE_CHANNELS ?= 1 2
GATE_GRANULE ?= 1

gate-sim-test:
	@test -s $(GATE_NETLIST) || { echo "gate-sim: no netlist $(GATE_NETLIST), run synthesis first"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@for channels in $(GATE_CHANNELS); do \
	  log=$(GATE_WORK)/$(GATE_TEST).ch$$channels.log; \
	  echo "gate-sim: $(GATE_TEST) seed $(GATE_SEED), $$channels channel(s), on $(GATE_NETLIST), log in $$log"; \
	  start=$$SECONDS; $(GATE_SIM) $(GATE_TEST_INIT) -f dv/gate/top_gate.f +scenario=dv/tests/cases/$(GATE_TEST).txt \
	    +channels=$$channels +granule=$(GATE_GRANULE) --top tb_top --seed $(GATE_SEED) > $$log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED' $$log; then \
	    tail -20 $$log; echo "gate-sim: $(GATE_TEST) with $$channels channel(s) FAILED"; exit 1; fi; \
	  echo "gate-sim: $(GATE_TEST) with $$channels channel(s) passed ($$(( SECONDS - start )) s)"; \
	done

# Reset from unknown state with every control output known afterwards, in both modes
gate-sim-reset:
	@test -s $(GATE_NETLIST) || { echo "gate-sim: no netlist $(GATE_NETLIST), run synthesis first"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@for channels in $(GATE_CHANNELS); do \
	  log=$(GATE_WORK)/reset.ch$$channels.log; \
	  echo "gate-sim: reset from X, $$channels channel(s), on $(GATE_NETLIST), log in $$log"; \
	  start=$$SECONDS; $(GATE_SIM) -f dv/gate/reset_gate.f --top tb_gate_reset --seed $(GATE_SEED) \
	    +channels=$$channels +granule=$(GATE_GRANULE) > $$log 2>&1; status=$$?; \
	  grep '^gate reset:' $$log | sed 's/^gate reset: /gate-sim: /'; \
	  if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED' $$log; then \
	    tail -20 $$log; echo "gate-sim: reset with $$channels channel(s) FAILED"; exit 1; fi; \
	  echo "gate-sim: reset with $$channels channel(s) passed ($$(( SECONDS - start )) s)"; \
	done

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

# One top-level test on the netlist
gate-sim-test:
	@test -s $(GATE_NETLIST) || { echo "gate-sim: no netlist $(GATE_NETLIST), run synthesis first"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "gate-sim: $(GATE_TEST) seed $(GATE_SEED) on $(GATE_NETLIST), log in $(GATE_WORK)/$(GATE_TEST).log"
	@start=$$SECONDS; $(GATE_SIM) $(GATE_TEST_INIT) -f dv/gate/top_gate.f +scenario=dv/tests/cases/$(GATE_TEST).txt \
	  --top tb_top --seed $(GATE_SEED) > $(GATE_WORK)/$(GATE_TEST).log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED' $(GATE_WORK)/$(GATE_TEST).log; then \
	    tail -20 $(GATE_WORK)/$(GATE_TEST).log; echo "gate-sim: $(GATE_TEST) FAILED"; exit 1; fi; \
	  echo "gate-sim: $(GATE_TEST) passed ($$(( SECONDS - start )) s)"

# Reset from unknown state with every control output known afterwards
gate-sim-reset:
	@test -s $(GATE_NETLIST) || { echo "gate-sim: no netlist $(GATE_NETLIST), run synthesis first"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "gate-sim: reset from X on $(GATE_NETLIST), log in $(GATE_WORK)/reset.log"
	@start=$$SECONDS; $(GATE_SIM) -f dv/gate/reset_gate.f --top tb_gate_reset --seed $(GATE_SEED) \
	  > $(GATE_WORK)/reset.log 2>&1; status=$$?; \
	  grep '^gate reset:' $(GATE_WORK)/reset.log | sed 's/^gate reset: /gate-sim: /'; \
	  if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED' $(GATE_WORK)/reset.log; then \
	    tail -20 $(GATE_WORK)/reset.log; echo "gate-sim: reset FAILED"; exit 1; fi; \
	  echo "gate-sim: reset passed ($$(( SECONDS - start )) s)"

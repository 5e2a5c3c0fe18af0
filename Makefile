# Utena-MEE build

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
FORMAL_JOBS ?= 4

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
include tools/gate_sim.mk

RTL_F := rtl/ume.f
MODELS_F := rtl/models.f
RTL_SRCS := $(shell expand() { while read -r word path; do if [ "$$word" = -f ]; then expand < "$$path"; else echo "$$word"; fi; done; }; expand < $(RTL_F))
UNIT_TOPS := $(filter-out ume_clock_gate,$(shell sed -n 's/^module \(ume_[a-z0-9_]*\).*/\1/p' $(filter-out rtl/ume_pkg.sv,$(RTL_SRCS))))
CASE_GENS := $(wildcard dv/gen/*.py)

# Check the top level first, because it takes longest
CHECK_TOPS := $(filter ume_top,$(UNIT_TOPS)) $(filter-out ume_top,$(UNIT_TOPS))
UNIT_LINTS := $(addprefix lint-,$(CHECK_TOPS))
UNIT_ELABS := $(addprefix elab-,$(CHECK_TOPS))

.PHONY: all lint test elab cases model mutants formal synth pnr clean $(UNIT_LINTS) $(UNIT_ELABS)

all: lint test elab

# Regenerate expected values from the reference crypto, and the AES layer table
cases:
	@for gen in $(CASE_GENS); do echo "cases: $$gen"; $(PYTHON) $$gen || exit 1; done
	@echo "cases: rtl/crypto/gen_aes_mix_pkg.py"; $(PYTHON) rtl/crypto/gen_aes_mix_pkg.py

# Verilator -Wall and slang on every module as top, JOBS modules at a time
lint:
	@mkdir -p $(BUILD)/lint
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target $(UNIT_LINTS)

$(UNIT_LINTS): lint-%:
	@echo "lint: $*"
	@fail=0; \
	verilator --lint-only -Wall --timing -Wno-fatal --top-module $* rtl/lint/waivers.vlt \
	  -f $(RTL_F) -f $(MODELS_F) > $(BUILD)/lint/$*.verilator.log 2>&1; \
	if grep -q '%\(Warning\|Error\)' $(BUILD)/lint/$*.verilator.log; then \
	  cat $(BUILD)/lint/$*.verilator.log; fail=1; fi; \
	slang --quiet --top $* -f $(RTL_F) -f $(MODELS_F) > $(BUILD)/lint/$*.slang.log 2>&1 \
	  || { cat $(BUILD)/lint/$*.slang.log; fail=1; }; \
	exit $$fail

# Synthesis reader: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target $(UNIT_ELABS)

$(UNIT_ELABS): elab-%:
	@echo "elab: $*"
	@$(ELAB) --top $* $(ELAB_FLAGS) --ours rtl/models/fakeram7_256x256.sv \
	  --ours rtl/models/fakeram7_64x256.sv --ours rtl/models/fakeregfile_64x64.sv \
	  $(RTL_SRCS) > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }

# Unit and top-level tests in the simulator
test: cases
	@SIM="$(SIM) $(SIM_FLAGS)" BUILD=$(BUILD)/test JOBS=$(JOBS) dv/run_tests.sh '$(TEST_FILTER)'

# Line, branch and cover-point coverage under Verilator
.PHONY: coverage
coverage: cases
	@BUILD=$(BUILD)/cov JOBS=$(JOBS) TEST_FILTER='$(TEST_FILTER)' $(PYTHON) dv/cov/run.py

# Deliberate one-line faults applied to copies of the RTL
mutants:
	@SIM="$(SIM) $(SIM_FLAGS)" SIM_ELAB="$(SIM_ELAB)" BUILD=$(CURDIR)/$(BUILD)/mutants JOBS=$(JOBS) \
	  dv/mutants/run.sh

model:
	@$(MAKE) -C dv/model

# Bounded and inductive proofs at small sizes
formal:
	@BUILD=$(BUILD)/formal JOBS=$(FORMAL_JOBS) formal/run.sh '$(PROOF_FILTER)'

# Layout of one block, its figures and its equivalence to the RTL, outside CI
pnr:
	@$(MAKE) --no-print-directory pnr-layout
	@$(MAKE) --no-print-directory pnr-report
	@$(MAKE) --no-print-directory equiv

# The same for each unit, synthesized alone
PNR_UNITS ?= ume_aes_pool ume_ghash ume_tracker ume_front_end ume_ctr_cache ume_mac_cache \
  ume_walker ume_tree_top ume_key_table ume_reenc ume_init ume_dn_arbiter ume_regs \
  ume_top_glue ume_activity ume_cmd_once ume_init_drain ume_qchannel ume_reenc_line
.PHONY: pnr-units
pnr-units:
	@fail=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit \
	    && $(MAKE) --no-print-directory pnr PNR_TOP=$$unit || fail=1; \
	done; exit $$fail

clean:
	rm -rf $(BUILD)

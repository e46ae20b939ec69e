# ============================================================================
# Makefile : lint, test, elaboration, models, proofs and mutants
# ============================================================================
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD := build

# Lint builds: <top>:<file list>[:<extra argument>,<extra argument>...]
LINT_BUILDS := \
	gsb_sync:rtl/prim/prim.f \
	gsb_sync:rtl/prim/prim.f:-GWIDTH=4,-GSTAGES=3 \
	gsb_reset_sync:rtl/prim/prim.f \
	gsb_fifo:rtl/prim/prim.f \
	gsb_fifo:rtl/prim/prim.f:-GDEPTH=1 \
	gsb_async_fifo:rtl/prim/prim.f \
	gsb_rr_arbiter:rtl/prim/prim.f \
	gsb_rr_arbiter:rtl/prim/prim.f:-GN=1 \
	gsb_sram_1rw:rtl/prim/prim.f \
	gsb_sram_1r1w:rtl/prim/prim.f \
	gsb_crc32:rtl/prim/prim.f \
	gsb_prbs:rtl/prim/prim.f \
	gsb_prim_elab:syn/prim_elab.f \
	gsb_prim_elab:syn/prim_elab.f:-DGSB_ASAP7_MACROS,rtl/prim/sim/fakeram7_256x256.sv,rtl/prim/sim/fakeregfile_128x64.sv

LINT_WAIVERS := syn/lint_waivers.vlt

# Elaboration: the primitives wrapper, and the design once its file list exists
ELAB_TOP ?= gsb_top
ELAB_FILES ?= rtl/gsb.f
PRIM_ELAB_TOP := gsb_prim_elab
PRIM_ELAB_FILES := syn/prim_elab.f

MODEL_TIMEOUT := 300
FORMAL_DIR := formal

.PHONY: all test lint elab model formal mutants clean

all: lint test elab

test:
	dv/run_tests.sh $(TESTS)

lint:
	@mkdir -p $(BUILD); failed=0; \
	for build in $(LINT_BUILDS); do \
	  IFS=: read -r top list extra <<< "$$build"; \
	  args=$${extra//,/ }; \
	  echo "lint $$top $$list $$args"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -f $$list $$args --top-module $$top \
	    >/dev/null 2>$(BUILD)/lint.tmp || { cat $(BUILD)/lint.tmp; failed=1; }; \
	  slang -q -f $$list $$args --top $$top || failed=1; \
	done; \
	rm -f $(BUILD)/lint.tmp; \
	[[ $$failed -eq 0 ]] && echo "lint clean"

$(BUILD)/elab:
	mkdir -p $@

elab: | $(BUILD)/elab
	TMPDIR=/tmp ELAB_TOP=$(PRIM_ELAB_TOP) ELAB_FILES=$(PRIM_ELAB_FILES) \
	  yosys -q -l $(BUILD)/elab/$(PRIM_ELAB_TOP).log -c syn/elab.tcl >/dev/null
	@if [[ -f $(ELAB_FILES) ]]; then \
	  TMPDIR=/tmp ELAB_TOP=$(ELAB_TOP) ELAB_FILES=$(ELAB_FILES) \
	    yosys -q -l $(BUILD)/elab/$(ELAB_TOP).log -c syn/elab.tcl >/dev/null; \
	else \
	  echo "elab: $(ELAB_FILES) not present, $(ELAB_TOP) not elaborated"; \
	fi
	@echo "elab clean"

model:
	@mkdir -p $(BUILD)/model; \
	models=$$(ls model/*.m 2>/dev/null); \
	[[ -n $$models ]] || { echo "no models in model/"; exit 1; }; \
	failed=0; \
	for m in $$models; do \
	  name=$$(basename $$m .m); \
	  echo "model $$name"; \
	  rumur --output $(BUILD)/model/$$name.c $$m && \
	  cc -O2 -mcx16 -pthread -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c && \
	  timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$name >$(BUILD)/model/$$name.log 2>&1; \
	  rc=$$?; tail -n 4 $(BUILD)/model/$$name.log; echo; \
	  if [[ $$rc -ne 0 ]]; then echo "FAIL model $$name (exit $$rc)"; failed=1; fi; \
	done; \
	[[ $$failed -eq 0 ]]

formal:
	@mkdir -p $(BUILD)/formal; \
	proofs=$$(ls $(FORMAL_DIR)/*.sby 2>/dev/null); \
	if [[ -z $$proofs ]]; then echo "no proofs in $(FORMAL_DIR)/"; exit 0; fi; \
	failed=0; \
	for p in $$proofs; do \
	  name=$$(basename $$p .sby); \
	  if sby -f --prefix $(BUILD)/formal/$$name $$p >$(BUILD)/formal/$$name.log 2>&1; then \
	    echo "PASS formal $$name"; \
	  else \
	    echo "FAIL formal $$name, see $(BUILD)/formal/$$name.log"; failed=1; \
	  fi; \
	done; \
	[[ $$failed -eq 0 ]]

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

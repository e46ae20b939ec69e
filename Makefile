# ============================================================================
# Makefile : lint, tests, coverage, elaboration, models, proofs and mutants
# ============================================================================
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD := build

# Job slots of the test, proof and mutant runs, one per core unless given
JOBS ?= $(shell nproc)
export JOBS

# Lint builds: <top>:<file list>[:<extra argument>,<extra argument>...]
LINT_BUILDS := \
	gsb_top:rtl/gsb.f \
	gsb_top:rtl/gsb.f:-DGSB_TOP_CFG=GSB_CFG_SMALL \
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
	gsb_prim_elab:syn/prim_elab.f:-DGSB_ASAP7_MACROS,rtl/prim/sim/fakeram7_64x256.sv,rtl/prim/sim/fakeram7_256x256.sv,rtl/prim/sim/fakeregfile_128x64.sv

LINT_WAIVERS := syn/lint_waivers.vlt

# Elaboration: the primitives wrapper, and the design once its file list exists
ELAB_TOP ?= gsb_top
ELAB_FILES ?= rtl/gsb.f
PRIM_ELAB_TOP := gsb_prim_elab
PRIM_ELAB_FILES := syn/prim_elab.f

MODEL_TIMEOUT := 300
FORMAL_DIR := formal

# Synthesis and timing: one unit top with UNIT=<module>, or gsb_top assembled
# from the unit netlists and its own glue
UNIT ?= gsb_top
# ABC does not see the 30% port budgets of the SDC, so it maps for the core
# period less that budget.
SYNTH_ABC_DELAY := 1458
SYNTH_LIB_DIR := $(BUILD)/synth/lib
SYNTH_CELL_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LIB_FILES := $(addprefix $(SYNTH_LIB_DIR)/,$(notdir $(SYNTH_CELL_LIBS:.gz=)))
SYNTH_COMMON := rtl/pkg/gsb_pkg.sv rtl/prim/prim.f
SYNTH_UNITS := gsb_port gsb_time_base gsb_classifier gsb_correlator gsb_control \
	gsb_sample_router gsb_hist gsb_probe_gen gsb_probe_chk gsb_dma
SYNTH_FILES_gsb_port := $(SYNTH_COMMON) rtl/time/time.f rtl/port/port.f
SYNTH_FILES_gsb_time_base := $(SYNTH_COMMON) rtl/time/time.f
SYNTH_FILES_gsb_classifier := $(SYNTH_COMMON) rtl/cls/cls.f
SYNTH_FILES_gsb_correlator := $(SYNTH_COMMON) rtl/corr/corr.f
SYNTH_FILES_gsb_control := $(SYNTH_COMMON) rtl/ctrl/ctrl.f
SYNTH_FILES_gsb_sample_router := $(SYNTH_COMMON) rtl/router/router.f
SYNTH_FILES_gsb_hist := $(SYNTH_COMMON) rtl/hist/hist.f
SYNTH_FILES_gsb_probe_gen := $(SYNTH_COMMON) rtl/probe/probe_gen.f
SYNTH_FILES_gsb_probe_chk := $(SYNTH_COMMON) rtl/probe/probe_chk.f
SYNTH_FILES_gsb_dma := $(SYNTH_COMMON) rtl/time/time.f rtl/dma/dma.f

# Ports 1 to 7 differ from port 0 (gsb_port) only by PORT_INDEX, which is
# folded into constants, so each gets its own netlist.
SYNTH_PORT_COPIES := $(addprefix gsb_port_,1 2 3 4 5 6 7)
$(foreach copy,$(SYNTH_PORT_COPIES), \
  $(eval SYNTH_FILES_$(copy) := $(SYNTH_FILES_gsb_port)) \
  $(eval SYNTH_TOP_$(copy) := gsb_port) \
  $(eval SYNTH_PARAMS_$(copy) := PORT_INDEX=$(subst gsb_port_,,$(copy))))

SYNTH_FILES_gsb_top := rtl/gsb.f
SYNTH_BLACKBOX_gsb_top := $(SYNTH_UNITS)
synth_netlist = $(BUILD)/synth/$(1)/$(1).v
SYNTH_NETLISTS_gsb_top := $(call synth_netlist,gsb_top) \
	$(foreach unit,$(SYNTH_UNITS) $(SYNTH_PORT_COPIES),$(call synth_netlist,$(unit)))
SYNTH_NETLISTS := $(or $(SYNTH_NETLISTS_$(UNIT)),$(call synth_netlist,$(UNIT)))
SYNTH_DIR := $(BUILD)/synth/$(UNIT)

# A netlist depends on its file lists and the sources in their folders
synth_sources = $(foreach list,$(1),$(list) $(if $(filter %.f,$(list)),$(wildcard $(dir $(list))*.sv)))
SYNTH_SOURCES_gsb_top := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv)

.PHONY: all test coverage lint elab model formal mutants synth pnr pnr_synth seeds full_long layout_test \
	netlist_test clean

all: lint test elab

test:
	dv/run_tests.sh $(TESTS)

# Line, branch and cover point coverage of the last make test
coverage:
	python3 dv/scripts/coverage.py $(TESTS)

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
	  rumur --threads $(JOBS) --output $(BUILD)/model/$$name.c $$m && \
	  cc -O2 -mcx16 -pthread -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c && \
	  timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$name >$(BUILD)/model/$$name.log 2>&1; \
	  rc=$$?; tail -n 4 $(BUILD)/model/$$name.log; echo; \
	  if [[ $$rc -ne 0 ]]; then echo "FAIL model $$name (exit $$rc)"; failed=1; fi; \
	done; \
	[[ $$failed -eq 0 ]]

# Proofs run in parallel, one job slot each, and the tasks of one proof one
# after the other. A failing proof listed in the known-failure file as
# formal/<name> is reported but does not fail the target.
formal:
	@mkdir -p $(BUILD)/formal; \
	proofs=$$(ls $(FORMAL_DIR)/*.sby 2>/dev/null); \
	if [[ -z $$proofs ]]; then echo "FAIL formal: no .sby file in $(FORMAL_DIR)/"; exit 1; fi; \
	source dv/scripts/slots.sh; slots_open $(JOBS) || exit 1; \
	for p in $$proofs; do name=$$(basename $$p .sby); rm -f $(BUILD)/formal/$$name.rc; \
	  ( slots_take 1; TMPDIR=/tmp sby -j 1 -f --prefix $(BUILD)/formal/$$name $$p >$(BUILD)/formal/$$name.log 2>&1; \
	    echo $$? >$(BUILD)/formal/$$name.rc; slots_give 1 ) & \
	done; wait; failed=0; \
	for p in $$proofs; do name=$$(basename $$p .sby); log=$(BUILD)/formal/$$name.log; \
	  if [[ $$(cat $(BUILD)/formal/$$name.rc 2>/dev/null) == 0 ]] && grep -q "DONE (PASS, rc=0)" $$log && \
	     ! grep -q -E "DONE \((FAIL|UNKNOWN|TIMEOUT|ERROR)" $$log; then echo "PASS formal $$name"; \
	  else \
	    reason=$$(grep -E "^formal/$$name( |$$)" dv/known_failures.txt | head -n 1 | cut -d' ' -f2-); \
	    if [[ -n $$reason ]]; then echo "FAIL formal $$name (known: $$reason)"; \
	    else echo "FAIL formal $$name, see $$log"; failed=1; fi; \
	  fi; \
	done; [[ $$failed -eq 0 ]]

mutants:
	dv/mutants/run.sh

# Further seeds of the top-level random run, outside CI: make seeds N=20
N ?= 10
seeds:
	dv/top/seeds.sh $(N)

# Full-size worst case over more than one age limit, outside CI
FULL_LONG_ARGS := +test=worst +seed=41 +age=1563 +traffic_ns=120000 +cycles=4000000 +distinct=1
full_long:
	dv/run_tests.sh top_full
	log=$(BUILD)/test/top_full/long.log; \
	  $(BUILD)/test/top_full/obj_dir/sim +verilator+rand+reset+2 $(FULL_LONG_ARGS) \
	    +verilator+coverage+file+$(BUILD)/test/top_full/long.dat | tee $$log; \
	  grep -q "TEST PASSED" $$log && ! grep -q -E "TEST FAILED|%Error|%Fatal" $$log

# Correlator at the layout configuration, outside CI
layout_test:
	dv/run_tests.sh corr_layout

# Gate-level runs outside CI: reset release from X of the GSB_CFG_GATE netlist
# in Icarus, then each unit netlist in the RTL top level in Verilator.
# NETLIST_STEPS picks steps, NETLIST_MEM_GB caps each unit build and run.
netlist_test:
	dv/gate/run.sh

synth: $(SYNTH_NETLISTS)
	@echo "sta $(UNIT)"
	TMPDIR=/tmp SYNTH_TOP=$(UNIT) SYNTH_DIR=$(SYNTH_DIR) SYNTH_LIB_DIR=$(SYNTH_LIB_DIR) \
	  SYNTH_NETLISTS="$(SYNTH_NETLISTS)" SYNTH_SDC=syn/gsb.sdc \
	  /usr/bin/time -v -o $(SYNTH_DIR)/sta_time.txt \
	  sta -no_init -no_splash -exit syn/sta.tcl >$(SYNTH_DIR)/sta.log 2>&1
	@! grep -E "module [^ ]+ not found" $(SYNTH_DIR)/sta.log || \
	  { echo "synth $(UNIT): a unit netlist is missing, see $(SYNTH_DIR)/sta.log"; exit 1; }
	@cat $(SYNTH_DIR)/design_size.txt
	@cat $(SYNTH_DIR)/timing_summary.txt
	@grep -q "^crossing_wns -*[0-9]\|^crossing_wns none: one clock" $(SYNTH_DIR)/timing_summary.txt || \
	  { echo "synth $(UNIT): clock-domain crossings not timed, see $(SYNTH_DIR)/crossings.txt"; exit 1; }
	@grep -q "^crossing_flagged 0$$" $(SYNTH_DIR)/timing_summary.txt || \
	  { echo "synth $(UNIT): flagged clock-domain crossings, see $(SYNTH_DIR)/crossings.txt"; exit 1; }
	@$(if $(SYNTH_BLACKBOX_$(UNIT)),grep -q "^boundary_wns -*[0-9]" $(SYNTH_DIR)/timing_summary.txt || \
	  { echo "synth $(UNIT): no unit boundary timed (see $(SYNTH_DIR)/sta.log)"; exit 1; },true)
	@awk '$$1 == "setup_wns" { met = ($$2 != "none:" && $$2 + 0 >= 0) } END { exit !met }' \
	  $(SYNTH_DIR)/timing_summary.txt || \
	  { echo "synth $(UNIT): setup not met, see $(SYNTH_DIR)/failing_paths.txt"; exit 1; }

$(SYNTH_LIB_DIR)/%.lib:
	@mkdir -p $(@D)
	@[[ -n "$(FLOW_HOME)" ]] || { echo "synth: FLOW_HOME not set, ASAP7 libraries not found"; exit 1; }
	zcat -f $(filter %/$*.lib %/$*.lib.gz,$(SYNTH_CELL_LIBS)) >$@.tmp && mv $@.tmp $@

# Yosys recursion on the classifier overflows the default 8 MB stack. The
# limit is raised to a finite size because glibc gives threads only 2 MB
# when it is unlimited.
.SECONDEXPANSION:
$(BUILD)/synth/%.v: $$(or $$(SYNTH_SOURCES_$$(notdir $$*)),$$(call synth_sources,$$(SYNTH_FILES_$$(notdir $$*)))) \
		syn/synth.tcl | $(SYNTH_LIB_FILES)
	@[[ -n "$(SYNTH_FILES_$(notdir $*))" ]] || { echo "synth: no file list for $(notdir $*)"; exit 1; }
	@[[ -n "$(FLOW_HOME)" ]] || { echo "synth: FLOW_HOME not set, ASAP7 libraries not found"; exit 1; }
	@mkdir -p $(@D)
	@echo "synth $(notdir $*)"
	ulimit -s 1048576; \
	TMPDIR=/tmp SYNTH_TOP=$(or $(SYNTH_TOP_$(notdir $*)),$(notdir $*)) SYNTH_NAME=$(notdir $*) \
	  SYNTH_FILES="$(SYNTH_FILES_$(notdir $*))" SYNTH_PARAMS="$(SYNTH_PARAMS_$(notdir $*))" \
	  SYNTH_BLACKBOX="$(SYNTH_BLACKBOX_$(notdir $*))" SYNTH_DIR=$(@D) SYNTH_LIB_DIR=$(SYNTH_LIB_DIR) \
	  SYNTH_DELAY=$(SYNTH_ABC_DELAY) /usr/bin/time -v -o $(@D)/synth_time.txt \
	  yosys -q -l $(@D)/synth.log -c syn/synth.tcl >/dev/null
	@grep -m1 -E "cells *$$" $(@D)/stat.txt

# Layout on the OpenROAD flow, one unit with UNIT=<module> or the release set.
# A unit past the flow's size at its layout configuration is laid out as its
# sub-modules, each from the unit's file list.
PNR_PARTS_gsb_correlator := gsb_corr_bank gsb_corr_regs gsb_corr_ring
PNR_PARTS_gsb_classifier := gsb_cls_parse gsb_pnr_cls_match gsb_cls_key gsb_cls_regs gsb_cls_exit
PNR_PARTS_gsb_port := gsb_port_rx gsb_port_tx gsb_time_replica gsb_port_rx_admit gsb_port_asm \
	gsb_port_regs gsb_pnr_port_rec_fifo gsb_pnr_port_ptx_fifo
PNR_SPLIT_UNITS := gsb_correlator gsb_classifier gsb_port
$(foreach unit,$(PNR_SPLIT_UNITS),$(foreach part,$(PNR_PARTS_$(unit)), \
  $(eval PNR_FILES_$(part) := $(SYNTH_FILES_$(unit)))))
PNR_FILES_gsb_pnr_cls_match += syn/pnr/gsb_pnr_cls_match.sv
PNR_FILES_gsb_pnr_port_rec_fifo += syn/pnr/gsb_pnr_port_rec_fifo.sv
PNR_FILES_gsb_pnr_port_ptx_fifo += syn/pnr/gsb_pnr_port_ptx_fifo.sv
pnr_files = $(or $(PNR_FILES_$(1)),$(SYNTH_FILES_$(1)))

PNR_UNITS := gsb_control gsb_probe_gen gsb_sample_router gsb_dma gsb_time_base gsb_hist \
	gsb_probe_chk $(foreach unit,$(PNR_SPLIT_UNITS),$(PNR_PARTS_$(unit)))
PNR_LIST := $(if $(filter gsb_top,$(UNIT)),$(PNR_UNITS),$(or $(PNR_PARTS_$(UNIT)),$(UNIT)))
PNR_CORES ?= $(shell nproc)
PNR_RUN = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	UNIT=$(1) PNR_FILES="$(call pnr_files,$(1))" PNR_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES)

pnr:
	@[[ -n "$(FLOW_HOME)" ]] || { echo "pnr: FLOW_HOME not set"; exit 1; }
ifneq ($(words $(PNR_LIST)),1)
	@failed=0; for unit in $(PNR_LIST); do \
	  echo "pnr $$unit"; mkdir -p $(BUILD)/pnr/$$unit; \
	  $(MAKE) --no-print-directory pnr UNIT=$$unit >$(BUILD)/pnr/$$unit/make.log 2>&1 || failed=1; \
	done; \
	python3 syn/pnr/report.py $(addprefix $(BUILD)/pnr/,$(PNR_LIST)) || failed=1; \
	[[ $$failed -eq 0 ]]
else
	@[[ -n "$(call pnr_files,$(UNIT))" ]] || { echo "pnr: no file list for UNIT=$(UNIT)"; exit 1; }
	@mkdir -p $(BUILD)/pnr/$(UNIT)
	$(call PNR_RUN,$(UNIT)) finish 2>&1 | tee $(BUILD)/pnr/$(UNIT)/flow.log
	python3 syn/pnr/report.py $(BUILD)/pnr/$(UNIT)
endif

# Flow synthesis alone, then the cells of every module it keeps
pnr_synth:
	@[[ -n "$(FLOW_HOME)" ]] || { echo "pnr_synth: FLOW_HOME not set"; exit 1; }
	@[[ -n "$(call pnr_files,$(UNIT))" ]] || { echo "pnr_synth: no file list for UNIT=$(UNIT)"; exit 1; }
	@mkdir -p $(BUILD)/pnr/$(UNIT)
	$(call PNR_RUN,$(UNIT)) synth >$(BUILD)/pnr/$(UNIT)/synth.log 2>&1
	@awk '/^=== / { module = $$2 } / cells$$/ { print module, $$1 }' \
	  $(BUILD)/pnr/$(UNIT)/reports/asap7/$(UNIT)/base/synth_stat.txt

clean:
	rm -rf $(BUILD)

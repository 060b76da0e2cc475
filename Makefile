# Tody-RC build and test entry points
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
# Without -j on the command line, make runs JOBS jobs at once
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif
TOP := tdy_rc
RTL_F := rtl/tdy_rc.f
RTL_MIN_F := rtl/tdy_rc_min.f
VENV := $(BUILD)/venv
PYTHON := $(VENV)/bin/python

.PHONY: all ci lint elab test unit trace-check formal formal-tag model mutants venv clean

# Verilator's C++ goes through ccache when it is installed. A rebuilt model,
# a mutant's above all, then compiles only the files that changed.
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

all: lint elab test

# LINT
lint:
	verilator --lint-only -Wall -F $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall -F $(RTL_MIN_F) --top-module $(TOP)
	slang -q -F $(RTL_F) --top $(TOP)
	slang -q -F $(RTL_MIN_F) --top $(TOP)

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/full.log -c syn/elab.tcl -- $(RTL_F) $(BUILD)/elab/full.il
	yosys -q -l $(BUILD)/elab/min.log -c syn/elab.tcl -- $(RTL_MIN_F) $(BUILD)/elab/min.il

# FLOP COUNT
# Flop bits of the full build after proc and memory mapping, before any
# optimisation, per module type and per instance
.PHONY: flops
flops:
	mkdir -p $(BUILD)/flops
	yosys -q -l $(BUILD)/flops/yosys.log -c syn/flops.tcl -- $(RTL_F) $(BUILD)/flops/stat.txt
	python3 syn/flops.py $(BUILD)/flops/stat.txt $(BUILD)/flops/yosys.log | tee $(BUILD)/flops/report.txt

# SYNTHESIS AND TIMING (release step, outside CI)
# Full build at full buffer sizes, ASAP7 slow corner, report in $(SYNTH_DIR)/report.txt.
# SYNTH_TOP names one unit for a run of that unit alone at its default parameters.
SYNTH_TOP ?= tdy_rc
SYNTH_DIR ?= $(abspath $(BUILD))/synth
define SYNTH_STA
cd $(SYNTH_DIR) && SYNTH_TOP=$(SYNTH_TOP) sta -no_init -no_splash -exit $(CURDIR)/syn/sta.tcl > sta.log
python3 syn/report.py $(SYNTH_DIR) $(SYNTH_TOP)
endef

.PHONY: synth
synth:
	test -d "$(FLOW_HOME)/platforms/asap7"
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && yosys -q -l yosys.log -c $(CURDIR)/syn/synth.tcl -- \
	  $(CURDIR)/$(RTL_F) $(FLOW_HOME)/platforms/asap7 $(SYNTH_TOP)
	$(SYNTH_STA)

# Timing and report again on the netlist of the last synthesis run
.PHONY: synth-sta
synth-sta:
	test -f $(SYNTH_DIR)/netlist.v
	$(SYNTH_STA)

# LAYOUT (release step, outside CI)
# The layout build has two ports and 4 KB replay and read-return buffers. Each
# unit is its own run of the stock flow, named by its instance path, for
# example `make pnr PNR_UNIT=g_port[0].u_port.u_req.u_cpl`.
# The flow runs its steps one after another (-j1), because two of its
# floorplan rules race under a parallel make.
PNR_UNIT ?= g_port[0].u_port.u_ctl.u_dpc
PNR_PARAMS ?= NUM_PORTS=2 REPLAY_BYTES=4096 RDBUF_BYTES=4096
PNR_CORES ?= $(JOBS)
PNR_TAG = $(subst ],,$(subst [,_,$(subst .,_,$(PNR_UNIT))))
PNR_DIR ?= $(abspath $(BUILD))/pnr/$(PNR_TAG)
PNR_MACROS := $(shell sed -n 's|.*/\(fake[a-z0-9_x]*\)\.sv|\1|p' rtl/macros.f)
PLATFORM_DIR_ASAP7 := $(FLOW_HOME)/platforms/asap7

PNR_FLOW_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) \
  PNR_TAG=$(PNR_TAG) PNR_NAME="$$(cat $(PNR_DIR)/synth/top.txt)" \
  PNR_NETLIST=$(PNR_DIR)/synth/netlist.v PNR_SDC=$(CURDIR)/syn/pnr.sdc \
  PNR_DIE="$$(sed -n 's/^DIE_AREA=//p' $(PNR_DIR)/size.txt)" \
  PNR_CORE="$$(sed -n 's/^CORE_AREA=//p' $(PNR_DIR)/size.txt)" \
  PNR_MACRO_LEFS="$(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR_ASAP7)/lef/$(macro).lef)" \
  PNR_MACRO_LIBS="$(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR_ASAP7)/lib/NLDM/$(macro).lib)"

.PHONY: pnr pnr-report
pnr:
	test -d "$(PLATFORM_DIR_ASAP7)"
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)/synth
	cd $(PNR_DIR)/synth && SYNTH_UNIT='$(PNR_UNIT)' SYNTH_PARAMS='$(PNR_PARAMS)' TMPDIR=/tmp \
	  yosys -q -l yosys.log -c $(CURDIR)/syn/synth.tcl -- $(CURDIR)/$(RTL_F) $(PLATFORM_DIR_ASAP7) tdy_rc
	python3 syn/pnr_size.py $(PNR_DIR)/synth/netlist.v $(PNR_DIR)/synth/stat.txt > $(PNR_DIR)/size.txt
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile -C $(PNR_DIR) $(PNR_FLOW_ARGS) > $(PNR_DIR)/flow.log 2>&1
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile -C $(PNR_DIR) $(PNR_FLOW_ARGS) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=pnr_sta run > $(PNR_DIR)/sta.log 2>&1
	python3 syn/pnr_report.py $(PNR_DIR)

# Table of every unit laid out so far
pnr-report:
	python3 syn/pnr_report.py --table $(abspath $(BUILD))/pnr

# PYTHON TOOLS
venv: $(VENV)/.done
$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

# TESTS
include dv/unit.mk
include dv/tb.mk
include dv/enum.mk
include dv/regress.mk
include dv/coverage.mk

test: unit tb-test trace-check enum-expected-check

# Every packet of the top-level traces re-checked with cocotbext-pcie; the
# link error test corrupts packets on purpose, so its bad CRCs are counted.
# Tests that put no packet on the block's MAC interfaces are left out: the
# harness self-tests, the enumeration runs without the block, and the root
# port header test, which is served inside the block.
TB_NO_LINK := tb_selftest tb_mem_selftest tb_dma_selftest tb_dll_loopback enum_model enum_link ecam_rp

TB_TRACES := $(foreach config,$(TB_CONFIGS),$(addprefix $(TB_BUILD)/$(config)/,$(filter-out $(TB_NO_LINK),$(TB_TESTS))))

$(addsuffix .check,$(TB_TRACES)): %.check: %.result $(VENV)/.done
	@rm -f $@
	@case $(notdir $*) in link_err|dma_link_err|ecrc_replay) flags=--bad-crc-ok ;; dma_malformed) flags=--malformed-ok ;; ecrc_rx) flags="--bad-ecrc-ok --malformed-ok" ;; p2p_ecrc) flags=--bad-ecrc-ok ;; *) flags= ;; esac; \
	if $(PYTHON) dv/scripts/check_trace.py $$flags $*.trace > $*.check.log 2>&1; then \
	  mv $*.check.log $@; \
	fi

# Checks run in parallel; their reports are listed in order.
trace-check: tb-test $(addsuffix .check,$(TB_TRACES))
	@failed=0; \
	for config in $(TB_CONFIGS); do \
	  for test in $(filter-out $(TB_NO_LINK),$(TB_TESTS)); do \
	    out=$(TB_BUILD)/$$config/$$test; \
	    echo "$$config $$test:"; \
	    if [ -f $$out.check ]; then \
	      cat $$out.check; \
	    else \
	      cat $$out.check.log; \
	      case " $(TB_TRACE_KNOWN_FAIL) " in \
	        *" $$config/$$test "*) echo "  known failure, listed in the README" ;; \
	        *) failed=1 ;; \
	      esac; \
	    fi; \
	  done; \
	done; \
	[ $$failed -eq 0 ]

# FORMAL
# Every run is HARNESS/TASK of formal/HARNESS/HARNESS.sby, and the runs go side
# by side under make -j. sby exits non-zero on a failed, undecided or broken
# run, and a run that hangs is stopped by the time limit, so either fails.
FORMAL_DIR = $(abspath $(BUILD))/formal
FORMAL_LIMIT = timeout 900
FORMAL_RUNS = tag/kind4 tag/cover tag/retry fence/prove fence/cover \
  ord_rx/np ord_rx/cpl ord_rx/msi ord_rx/p ord_rx/cover ord_tx/np ord_tx/cpl ord_tx/p ord_tx/cover

$(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_RUNS))): $(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(dir $@)
	@rm -rf $(FORMAL_DIR)/$* $@
	@cd formal/$(dir $*) && if $(FORMAL_LIMIT) sby -f $(subst /,,$(dir $*)).sby \
	    -d $(FORMAL_DIR)/$* $(notdir $*) > $(FORMAL_DIR)/$*.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo fail > $@; \
	fi

formal: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_RUNS)))
	@failed=0; passed=0; \
	for run in $(FORMAL_RUNS); do \
	  if [ "$$(cat $(FORMAL_DIR)/$$run.result)" = pass ]; then \
	    echo "PASS formal $$run: $$(grep -m1 -o 'DONE (.*)' $(FORMAL_DIR)/$$run.log)"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "FAIL formal $$run:"; tail -n 5 $(FORMAL_DIR)/$$run.log; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-ord_rx-%:
	rm -rf $(BUILD)/formal/ord_rx_$*
	mkdir -p $(BUILD)/formal
	cd formal/ord_rx && sby -f ord_rx.sby -d $(abspath $(BUILD))/formal/ord_rx_$* $*

formal-ord_tx-%:
	rm -rf $(BUILD)/formal/ord_tx_$*
	mkdir -p $(BUILD)/formal
	cd formal/ord_tx && sby -f ord_tx.sby -d $(abspath $(BUILD))/formal/ord_tx_$* $*

# MODEL CHECKING (outside CI)
model:
	bash model/run.sh $(BUILD)/model

# MUTANTS
# Run after the unit tests, which must pass first and which fill the compiler
# cache with every file a mutant leaves alone.
mutants: unit
	+python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

# One row of every unit (or MUTANTS_TOP_IDS) against the full build's top-level
# suite, one mutant at a time, each with its own top-level model (outside CI)
MUTANTS_TOP_IDS ?=
.PHONY: mutants-top
mutants-top:
	python3 scripts/mutants.py top --build $(abspath $(BUILD))/mutants_top --jobs $(JOBS) \
	  --cache $(CCACHE_DIR) $(if $(MUTANTS_TOP_IDS),--ids $(MUTANTS_TOP_IDS))

# The top-level models are the longest builds, so they are started first.
ci: tb-build lint elab test formal mutants coverage

FORCE:

clean:
	rm -rf $(BUILD)

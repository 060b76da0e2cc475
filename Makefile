# Tody-RC build and test entry points
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
JOBS ?= 8
TOP := tdy_rc
RTL_F := rtl/tdy_rc.f
RTL_MIN_F := rtl/tdy_rc_min.f
VENV := $(BUILD)/venv
PYTHON := $(VENV)/bin/python

.PHONY: all ci lint elab test unit trace-check formal model mutants venv clean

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

# SYNTHESIS AND TIMING (release step, outside CI)
# Full build at full buffer sizes, ASAP7 slow corner, report in $(SYNTH_DIR)/report.txt
SYNTH_DIR = $(abspath $(BUILD))/synth
.PHONY: synth
synth:
	test -d "$(FLOW_HOME)/platforms/asap7"
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && yosys -q -l yosys.log -c $(CURDIR)/syn/synth.tcl -- \
	  $(CURDIR)/$(RTL_F) $(FLOW_HOME)/platforms/asap7
	cd $(SYNTH_DIR) && sta -no_init -no_splash -exit $(CURDIR)/syn/sta.tcl > sta.log
	python3 syn/report.py $(SYNTH_DIR)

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

test: unit tb-test trace-check enum-expected-check

# Every packet of the top-level traces re-checked with cocotbext-pcie; the
# link error test corrupts packets on purpose, so its bad CRCs are counted.
# Tests that put no packet on the block's MAC interfaces are left out: the
# harness self-tests, the enumeration runs without the block, and the root
# port header test, which is served inside the block.
TB_NO_LINK := tb_selftest tb_dll_loopback enum_model enum_link ecam_rp

trace-check: venv tb-test
	for config in $(TB_CONFIGS); do \
	  for test in $(filter-out $(TB_NO_LINK),$(TB_TESTS)); do \
	    case $$test in link_err) flags=--bad-crc-ok ;; *) flags= ;; esac; \
	    echo "$$config $$test:"; \
	    $(PYTHON) dv/scripts/check_trace.py $$flags $(TB_BUILD)/$$config/$$test.trace; \
	  done; \
	done

# FORMAL
# Bounded proof of tag exclusivity at four entries, depth in the .sby file
formal:
	rm -rf $(BUILD)/formal/tag_bmc
	mkdir -p $(BUILD)/formal
	cd formal/tag && sby -f tag.sby -d $(abspath $(BUILD))/formal/tag_bmc bmc

# MODEL CHECKING (outside CI)
model:
	bash model/run.sh $(BUILD)/model

# MUTANTS
mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants

ci: lint elab test formal mutants

clean:
	rm -rf $(BUILD)

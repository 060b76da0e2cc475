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
# The design is split into its distinct units (syn/units.py), each unit is
# mapped by a Yosys job of its own, SYNTH_JOBS at a time, and OpenSTA times the
# linked netlist. Mapped units are kept in SYNTH_CACHE and reused while their
# RTLIL and syn/synth.tcl stay the same. SYNTH_TOP names one unit for a run of
# that unit alone at its default parameters.
SYNTH_TOP ?= tdy_rc
SYNTH_DIR ?= $(abspath $(BUILD))/synth
SYNTH_JOBS ?= 3
SYNTH_CACHE ?= $(abspath $(BUILD))/synth_cache
SYNTH_PLATFORM = $(FLOW_HOME)/platforms/asap7

# Split and map the design with parameters $(2) in folder $(1)
define SYNTH_UNITS
test -d "$(SYNTH_PLATFORM)"
rm -rf $(1)
mkdir -p $(1)
date +%s > $(1)/start.txt
cd $(1) && SYNTH_SPLIT=1 SYNTH_PARAMS='$(2)' yosys -q -l split.log -c $(CURDIR)/syn/synth.tcl -- \
  $(CURDIR)/$(RTL_F) $(SYNTH_PLATFORM) $(SYNTH_TOP)
python3 syn/units.py $(1) $(SYNTH_TOP)
$(MAKE) -j$(SYNTH_JOBS) -f syn/synth.mk SYNTH_DIR=$(1) SYNTH_SCRIPT=$(CURDIR)/syn/synth.tcl \
  SYNTH_FLIST=$(CURDIR)/$(RTL_F) SYNTH_PLATFORM=$(SYNTH_PLATFORM) SYNTH_CACHE=$(SYNTH_CACHE) $(1)/netlist.v
endef

define SYNTH_STA
cd $(SYNTH_DIR) && SYNTH_TOP=$(SYNTH_TOP) sta -no_init -no_splash -exit $(CURDIR)/syn/sta.tcl > sta.log
python3 syn/report.py $(SYNTH_DIR)
endef

.PHONY: synth synth-sta
synth:
	$(call SYNTH_UNITS,$(SYNTH_DIR),)
	$(SYNTH_STA)

# Timing and report again on the netlist of the last synthesis run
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
PNR_PARAMS ?= NUM_PORTS=2 REPLAY_BYTES=4096 REPLAY_WIDE_BYTES=4096 RDBUF_BYTES=4096
PNR_CORES ?= $(JOBS)
PNR_UTIL ?= 0.40
PNR_PIN_LAYERS ?= 1
# Flow settings of one attempt (NAME=VALUE ...), and its number
PNR_SETTINGS ?=
PNR_ATTEMPT ?= 1
PNR_TAG ?= $(subst ],,$(subst [,_,$(subst .,_,$(PNR_UNIT))))$(if $(filter-out 1,$(PNR_ATTEMPT)),_a$(PNR_ATTEMPT))
PNR_ROOT ?= $(abspath $(BUILD))/pnr
PNR_DIR ?= $(PNR_ROOT)/$(PNR_TAG)
PNR_LIST ?= syn/pnr_units.txt
PNR_MACROS := $(shell sed -n 's|.*/\(fake[a-z0-9_x]*\)\.sv|\1|p' rtl/macros.f)
PLATFORM_DIR_ASAP7 := $(FLOW_HOME)/platforms/asap7

PNR_FLOW_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) \
  PNR_TAG=$(PNR_TAG) PNR_PIN_LAYERS=$(PNR_PIN_LAYERS) PNR_NAME="$$(cat $(PNR_DIR)/synth/top.txt)" \
  PNR_NETLIST=$(PNR_DIR)/synth/netlist.v PNR_SDC=$(CURDIR)/syn/pnr.sdc \
  PNR_DIE="$$(sed -n 's/^DIE_AREA=//p' $(PNR_DIR)/size.txt)" \
  PNR_CORE="$$(sed -n 's/^CORE_AREA=//p' $(PNR_DIR)/size.txt)" \
  PNR_MACRO_LEFS="$(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR_ASAP7)/lef/$(macro).lef)" \
  PNR_MACRO_LIBS="$(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR_ASAP7)/lib/NLDM/$(macro).lib)" \
  $(PNR_SETTINGS)

.PHONY: pnr pnr-synth pnr-resume pnr-report pnr-all pnr-all-stop pnr-list-check
pnr:
	rm -rf $(PNR_DIR)
	$(MAKE) pnr-resume

# Synthesis of one unit, kept once it has finished
pnr-synth:
	test -d "$(PLATFORM_DIR_ASAP7)"
	mkdir -p $(PNR_DIR)/synth
	echo '$(PNR_UNIT)' > $(PNR_DIR)/unit.txt
	echo '$(PNR_ATTEMPT) PNR_UTIL=$(PNR_UTIL) PNR_PIN_LAYERS=$(PNR_PIN_LAYERS) $(PNR_SETTINGS)' > $(PNR_DIR)/attempt.txt
	test -f $(PNR_DIR)/synth/done || ( cd $(PNR_DIR)/synth && SYNTH_UNIT='$(PNR_UNIT)' SYNTH_PARAMS='$(PNR_PARAMS)' \
	  TMPDIR=/tmp yosys -q -l yosys.log -c $(CURDIR)/syn/synth.tcl -- $(CURDIR)/$(RTL_F) $(PLATFORM_DIR_ASAP7) tdy_rc )
	touch $(PNR_DIR)/synth/done

# The steps of one unit from where they stopped. The flow's own make takes up
# at its first unfinished step. Its copy of the netlist keeps the netlist's
# time, older than the step before it, so a finished synthesis step is marked
# old to keep make from running every step again.
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_TAG)/base
pnr-resume: pnr-synth
	python3 syn/pnr_size.py $(PNR_DIR)/synth/netlist.v $(PNR_DIR)/synth/stat.txt $(PNR_UTIL) $(PNR_PIN_LAYERS) > $(PNR_DIR)/size.txt
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile -C $(PNR_DIR) $(PNR_FLOW_ARGS) \
	  $$(test -f $(PNR_RESULTS)/1_synth.odb && echo -o $(PNR_RESULTS)/1_synth.odb -o $(PNR_RESULTS)/1_synth.sdc) \
	  >> $(PNR_DIR)/flow.log 2>&1
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile -C $(PNR_DIR) $(PNR_FLOW_ARGS) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=pnr_sta run > $(PNR_DIR)/sta.log 2>&1
	python3 syn/pnr_report.py $(PNR_DIR)

# Every unit of $(PNR_LIST), PNR_RUNS at a time, in the background. A unit is
# skipped once it has a report or a recorded failure, so a second call goes on
# where the first stopped. Progress is in $(PNR_ROOT)/all.log.
PNR_RUNS ?= 2
PNR_RUN_CORES ?= 2
PNR_MEMORY_GB ?= 12
# Clock time (any form date -d reads) at which every step of the list stops
# because the session ends; an attempt stopped there resumes at the next call.
PNR_DEADLINE ?=
pnr-all: pnr-list-check
	mkdir -p $(PNR_ROOT)
	! ( test -f $(PNR_ROOT)/all.pid && kill -0 $$(cat $(PNR_ROOT)/all.pid) 2> /dev/null )
	setsid nohup python3 syn/pnr_all.py --list $(PNR_LIST) --root $(PNR_ROOT) --runs $(PNR_RUNS) \
	  --cores $(PNR_RUN_CORES) --memory $(PNR_MEMORY_GB) \
	  $(if $(PNR_DEADLINE),--deadline $$(date -d '$(PNR_DEADLINE)' +%s)) $(PNR_ALL_ARGS) >> $(PNR_ROOT)/all.log 2>&1 < /dev/null & \
	  echo $$! > $(PNR_ROOT)/all.pid
	@echo "layout list running, pid $$(cat $(PNR_ROOT)/all.pid), log $(PNR_ROOT)/all.log"

# Every unit listed for port 0 whose parameters other than PORT differ on
# port 1 must be listed for port 1 as well
pnr-list-check:
	mkdir -p $(PNR_ROOT)
	slang -q -D SYNTHESIS -F $(RTL_F) -F rtl/macros.f --top tdy_rc $(addprefix -G ,$(PNR_PARAMS)) \
	  --ast-json $(PNR_ROOT)/ports.json --ast-json-scope 'tdy_rc.g_port[0]' --ast-json-scope 'tdy_rc.g_port[1]'
	python3 syn/pnr_ports.py $(PNR_ROOT)/ports.json syn/pnr_units.txt

# Stops the list runner and the units it started; they resume on the next pnr-all.
pnr-all-stop:
	test -f $(PNR_ROOT)/all.pid
	kill -TERM $$(cat $(PNR_ROOT)/all.pid)

# Table of every unit of the list, laid out or not
pnr-report:
	python3 syn/pnr_report.py --table $(PNR_LIST) $(PNR_ROOT)

# Unit outputs of the layout build that no flip-flop drives, and the units they
# feed, in $(PNR_BOUND_DIR)/report.txt and as a table in doc/pnr_bound.rst. The
# two checks at the end
# are known cases: the room check of u_room is combinational, the interrupt of
# u_dpc is a flip-flop.
PNR_BOUND_DIR ?= $(abspath $(BUILD))/pnr_bound
.PHONY: pnr-bound
pnr-bound:
	rm -rf $(PNR_BOUND_DIR)
	mkdir -p $(PNR_BOUND_DIR)/modules
	SYNTH_PARAMS='$(PNR_PARAMS)' yosys -q -l $(PNR_BOUND_DIR)/yosys.log -c syn/bound.tcl -- \
	  $(RTL_F) $(PNR_LIST) $(PNR_BOUND_DIR)
	python3 syn/bound.py $(PNR_BOUND_DIR)
	grep -q '^g_port\[p\]\.u_port\.u_room | o_own_ok | i_' $(PNR_BOUND_DIR)/report.txt
	! grep -q '^g_port\[p\]\.u_port\.u_ctl\.u_dpc | o_irq ' $(PNR_BOUND_DIR)/report.txt
	cp $(PNR_BOUND_DIR)/table.rst doc/pnr_bound.rst

# GATE-LEVEL CHECKS (release step, outside CI)
# The layout build's netlist from the same per-unit synthesis, every unit's
# netlist in place of its RTL.
GATE_DIR ?= $(abspath $(BUILD))/gate

GATE_CELLS = $(addprefix $(SYNTH_PLATFORM)/verilog/stdcell/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_MACROS = $(shell sed -n 's|^macros/|rtl/macros/|p' rtl/macros.f)
# The Liberty files that synthesis maps to, for the cell functions
GATE_LIBS = $(sort $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(SYNTH_PLATFORM)/lib/NLDM/asap7sc7p5t_$(group)_RVT_SS_*)))
GATE_UNIT_LIST = $(shell sed -n 's/^UNITS := //p' $(GATE_DIR)/synth/units.mk 2> /dev/null)

.PHONY: gate-netlist gate-cells gate-test gate-x
gate-netlist:
	$(call SYNTH_UNITS,$(GATE_DIR)/synth,$(PNR_PARAMS))
	$(MAKE) $(GATE_DIR)/synth/stat.txt

# Cells and flip-flops of the whole netlist, every unit instance counted
$(GATE_DIR)/synth/stat.txt: $(GATE_DIR)/synth/netlist.v
	yosys -q -p 'read_liberty -lib $(GATE_LIBS) $(SYNTH_PLATFORM)/lib/NLDM/fake*.lib; read_verilog $<' \
	  -p 'hierarchy -check -top tdy_rc; tee -q -o $@ stat -top tdy_rc'

# Verilator takes each unit with its cells written out as the logic of their
# Liberty functions, because the cell models, one instance per cell, made a
# 67,000-cell unit take longer than 16 minutes to verilate. Child units and
# RAM macros stay instances.
$(GATE_DIR)/logic/%.v: $(GATE_DIR)/synth/units/%/netlist.v dv/gate/logic.tcl
	mkdir -p $(@D)
	yosys -q -l $(@D)/$*.log -c dv/gate/logic.tcl -- $< $* $@ $(GATE_LIBS)

# The netlist's top is renamed, because the testbench shell takes its name.
$(GATE_DIR)/logic/tdy_rc_gate.v: $(GATE_DIR)/logic/tdy_rc.v $(GATE_DIR)/synth/netlist.v
	sed 's/^module tdy_rc(/module tdy_rc_gate(/' $< > $@
	grep -q '^module tdy_rc_gate(' $@

# Every cell type of the netlist, its Icarus model against its Liberty function
gate-cells: $(GATE_DIR)/synth/netlist.v
	mkdir -p $(GATE_DIR)/cells
	yosys -q -p 'read_liberty -ignore_miss_func $(GATE_LIBS); write_verilog -noattr $(GATE_DIR)/cells/functions.v'
	sed -i 's/^module \(\w*\)(/module \1_lib(/' $(GATE_DIR)/cells/functions.v
	python3 dv/gate/cellcheck.py $< $(GATE_DIR)/cells/functions.v $(GATE_DIR)/cells/tdy_gate_cells.v
	iverilog -g2012 -o $(GATE_DIR)/cells/cells.vvp -s tdy_gate_cells $(GATE_CELLS) $(GATE_DIR)/cells/functions.v \
	  $(GATE_DIR)/cells/tdy_gate_cells.v > $(GATE_DIR)/cells/build.log 2>&1 \
	  || { grep -v sorry $(GATE_DIR)/cells/build.log | tail -n 20; exit 1; }
	vvp -n $(GATE_DIR)/cells/cells.vvp > $(GATE_DIR)/cells/cells.log 2>&1 || { tail -n 20 $(GATE_DIR)/cells/cells.log; exit 1; }
	grep '^PASS' $(GATE_DIR)/cells/cells.log

# Top-level test on the netlist with the RAM macro models. GATE_UNITS=all
# takes the whole netlist; a list of units takes their netlists and keeps the
# RTL of the rest, top included. A listed unit must be a unit of its own
# module, with every unit below it listed too.
GATE_UNITS ?= all
space := $(subst ,, )
GATE_PART = $(if $(filter all,$(GATE_UNITS)),\
  $(GATE_DIR)/logic/tdy_rc_gate.v $(foreach unit,$(filter-out tdy_rc,$(GATE_UNIT_LIST)),$(GATE_DIR)/logic/$(unit).v),\
  $(GATE_DIR)/tdy_rc_rtl.sv $(filter-out rtl/tdy_pkg.sv rtl/tdy_rc.sv $(GATE_UNITS:%=rtl/%.sv),$(addprefix rtl/,$(shell cat $(RTL_F)))) \
  $(foreach unit,$(GATE_UNITS),$(GATE_DIR)/logic/$(unit).v))
GATE_TB_DIR = $(GATE_DIR)/tb_$(subst $(space),_,$(GATE_UNITS))

$(GATE_DIR)/tdy_rc_rtl.sv: rtl/tdy_rc.sv
	sed 's/^module tdy_rc$$/module tdy_rc_gate/' $< > $@
	grep -q '^module tdy_rc_gate$$' $@

# Every C++ file of the model includes the class header, which holds every
# net of the netlist and takes most of a file's compile time, so the model is
# split into larger files than the RTL model.
$(GATE_TB_DIR)/Vtb: $(GATE_PART) dv/gate/tdy_rc.sv $(wildcard dv/tb/*.cpp dv/tb/*.h dv/tests/*.cpp)
	$(if $(filter all,$(GATE_UNITS)),test -n '$(GATE_UNIT_LIST)')
	mkdir -p $(GATE_TB_DIR)
	+verilator $(TB_VFLAGS) --output-split 40000 -Wno-PINNOTFOUND rtl/tdy_pkg.sv $(GATE_PART) $(GATE_MACROS) \
	  dv/gate/tdy_rc.sv -CFLAGS "$(TB_CFLAGS) -DTDY_FULL_BUILD=1" --Mdir $(GATE_TB_DIR) -o Vtb $(abspath $(TB_SRCS))

gate-test: $(GATE_TB_DIR)/Vtb
	$< +test=gate_smoke +seed=$(TB_SEED) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
	  > $(GATE_TB_DIR)/gate_smoke.log 2>&1 || { tail -n 20 $(GATE_TB_DIR)/gate_smoke.log; exit 1; }
	grep '^PASS' $(GATE_TB_DIR)/gate_smoke.log

# Reset from X in Icarus, which starts every net and flop unknown, of the unit
# instance GATE_X_UNIT (empty for the whole block) and every unit below it,
# from the per-unit synthesis run in GATE_X_DIR
GATE_X_DIR ?= $(GATE_DIR)/synth
GATE_X_UNIT ?=
GATE_X_OUT = $(GATE_X_DIR)/x_$(or $(subst ],,$(subst [,_,$(subst .,_,$(GATE_X_UNIT)))),top)

gate-x:
	python3 dv/gate/xcheck.py $(GATE_X_DIR) '$(GATE_X_UNIT)' $(GATE_X_OUT)
	iverilog -g2012 -o $(GATE_X_OUT)/gate_x.vvp -s tdy_gate_x -f $(GATE_X_OUT)/netlists.f $(GATE_CELLS) \
	  $(GATE_MACROS) $(GATE_X_OUT)/tdy_gate_x.v > $(GATE_X_OUT)/build.log 2>&1 \
	  || { grep -v sorry $(GATE_X_OUT)/build.log | tail -n 20; exit 1; }
	vvp -n $(GATE_X_OUT)/gate_x.vvp > $(GATE_X_OUT)/gate_x.log 2>&1 || { tail -n 20 $(GATE_X_OUT)/gate_x.log; exit 1; }
	cat $(GATE_X_OUT)/gate_x.log
	grep -q '^PASS' $(GATE_X_OUT)/gate_x.log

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
# link error tests and bad_dllp_dropped corrupt packets on purpose, so their
# bad CRCs are counted.
# Tests that put no packet on the block's MAC interfaces are left out: the
# harness self-tests, the enumeration runs without the block, and the root
# port header test, which is served inside the block.
TB_NO_LINK := tb_selftest tb_mem_selftest tb_dma_selftest tb_dll_loopback enum_model enum_link ecam_rp

TB_TRACES := $(foreach config,$(TB_CONFIGS),$(addprefix $(TB_BUILD)/$(config)/,$(filter-out $(TB_NO_LINK),$(TB_TESTS))))

$(addsuffix .check,$(TB_TRACES)): %.check: %.result $(VENV)/.done
	@rm -f $@
	@case $(notdir $*) in link_err|dma_link_err|ecrc_replay|bad_dllp_dropped) flags=--bad-crc-ok ;; dma_malformed|dma_prefix_td) flags=--malformed-ok ;; ecrc_rx) flags="--bad-ecrc-ok --malformed-ok" ;; p2p_ecrc) flags=--bad-ecrc-ok ;; *) flags= ;; esac; \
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
FORMAL_RUNS = tag/kind4 tag/cover tag/retry fence/prove fence/cover fence/prove_wide fence/cover_wide \
  ord_rx/np ord_rx/cpl ord_rx/msi ord_rx/p ord_rx/cover ord_tx/np ord_tx/cpl ord_tx/p ord_tx/cover \
  refq/bmc refq/cover msi/msg msi/wr msi/wr_cover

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
# Run after the unit tests, whose compiler cache serves every file that a unit
# mutant leaves alone, and after the top-level tests that the table names. A
# unit mutant's run stops at its first failed check, and a mutant's cycle limit
# is four times the cycles of its test's passing run where that run counts them.
# Rows that survive their test or have not been closed, each a line of the
# README's known issues: run and reported, not failing the run
MUTANTS_OPEN ?=

MUTANTS_TOP_TESTS := $(sort $(shell sed -n 's/.*\ttop:\([a-z0-9_]*\)\t.*/\1/p' dv/mutants/mutants.tsv))

mutants: unit $(addprefix $(TB_BUILD)/full/,$(addsuffix .result,$(MUTANTS_TOP_TESTS)))
	+python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) --known-open "$(MUTANTS_OPEN)" \
	  --gold $(UNIT_BUILD) --no-cov "$(UNIT_NO_COV)" --gold-top $(TB_BUILD)/full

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

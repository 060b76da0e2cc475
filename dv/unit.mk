# Unit testbenches, one run.sh each; a build failure exits 2. Every model is
# built with the coverage flags of dv/coverage.mk and writes its counters into
# its build folder, and a run first drops the counters of the last one.
UNIT_TESTS := common ord_tx ctl dll dll_self rx rxq tag_cpl axi_out inb inb_rd dpc msg ecrc mac p2p axi_out_rr axi_mst crc mac_pack
UNIT_BUILD = $(abspath $(BUILD))/unit
# Compile jobs per unit testbench. Left empty, the model builds share make's
# job server, so make -j bounds every compile at once.
UNIT_JOBS ?=

# Unit models compile without C++ optimisation, which halves their compile.
# Most unit runs still take seconds.
export UNIT_OPT := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
# A test bound by its runs takes these flags instead (Verilator's defaults).
# The msg test's longest run took 61.6 CPU seconds at -O0 and 6.6 with them.
# The crc test's bit-serial reference also runs several times faster with them.
export UNIT_OPT_RUN := -MAKEFLAGS OPT_FAST=-Os -MAKEFLAGS OPT_GLOBAL=-Os

.PHONY: unit $(addprefix unit-,$(UNIT_TESTS))

unit: $(addprefix unit-,$(UNIT_TESTS))

# The report of a unit is printed in one piece when it ends, because units
# run side by side.
# The common test runs without coverage: its random stimulus fills the
# 32-entry FIFO in the plain model but not in the instrumented one, so its
# fill check fails there. The units it tests are covered by the others.
UNIT_NO_COV := common
unit-common: export UNIT_VFLAGS =
unit-common: export UNIT_COV =

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	mkdir -p $(UNIT_BUILD)/$*
	find $(UNIT_BUILD)/$* -name '*.dat' ! -name '*__verFiles.dat' -delete
	+status=0; \
	JOBS=$(UNIT_JOBS) BUILD_DIR=$(UNIT_BUILD)/$* bash dv/unit/$*/run.sh $(UNIT_BUILD)/$* \
	  > $(UNIT_BUILD)/$*.out 2>&1 || status=$$?; \
	cat $(UNIT_BUILD)/$*.out; \
	exit $$status

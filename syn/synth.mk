# One Yosys job per distinct unit, then the linked netlist, run by `make synth`
# and `make gate-netlist` with SYNTH_DIR holding the split design.
include $(SYNTH_DIR)/units.mk

UNIT_NETLISTS := $(foreach unit,$(UNITS),$(SYNTH_DIR)/units/$(unit)/netlist.v)

$(SYNTH_DIR)/netlist.v: $(UNIT_NETLISTS)
	cat $^ > $@

# abc hangs with a long TMPDIR, so its scratch files go to /tmp.
$(SYNTH_DIR)/units/%/netlist.v: $(SYNTH_DIR)/units/%.il
	mkdir -p $(@D)
	cd $(@D) && TMPDIR=/tmp yosys -q -l yosys.log -c $(SYNTH_SCRIPT) -- \
	  $(SYNTH_FLIST) $(SYNTH_PLATFORM) $* ../$*.il

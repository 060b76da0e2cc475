# One Yosys job per distinct unit, then the linked netlist, run by `make synth`
# and `make gate-netlist` with SYNTH_DIR holding the split design.
include $(SYNTH_DIR)/units.mk

UNIT_NETLISTS := $(foreach unit,$(UNITS),$(SYNTH_DIR)/units/$(unit)/netlist.v)

$(SYNTH_DIR)/netlist.v: $(UNIT_NETLISTS)
	cat $^ > $@

# A unit whose RTLIL and script were mapped before, in any run or build, is
# copied from the cache. abc hangs with a long TMPDIR, so its scratch files
# go to /tmp.
$(SYNTH_DIR)/units/%/netlist.v: $(SYNTH_DIR)/units/%.il
	mkdir -p $(@D)
	key=$$(cat $< $(SYNTH_SCRIPT) | sha1sum | cut -c1-20); \
	if [ -f $(SYNTH_CACHE)/$$key/netlist.v ]; then \
	  cp $(SYNTH_CACHE)/$$key/* $(@D)/ && echo $$key > $(@D)/cached; \
	else \
	  cd $(@D) && TMPDIR=/tmp yosys -q -l yosys.log -c $(SYNTH_SCRIPT) -- \
	    $(SYNTH_FLIST) $(SYNTH_PLATFORM) $* ../$*.il && \
	  mkdir -p $(SYNTH_CACHE)/$$key.$$$$ && cp netlist.v stat.txt yosys.log $(SYNTH_CACHE)/$$key.$$$$/ && \
	  { mv -T $(SYNTH_CACHE)/$$key.$$$$ $(SYNTH_CACHE)/$$key 2>/dev/null || rm -rf $(SYNTH_CACHE)/$$key.$$$$; }; \
	fi

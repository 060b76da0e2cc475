# Unit testbenches, one run.sh each; a build failure exits 2
UNIT_TESTS := common ord_tx ctl dll dll_self rx tag_cpl axi_out inb inb_rd msg
UNIT_BUILD = $(abspath $(BUILD))/unit

.PHONY: unit $(addprefix unit-,$(UNIT_TESTS))

unit: $(addprefix unit-,$(UNIT_TESTS))

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	mkdir -p $(UNIT_BUILD)/$*
	BUILD_DIR=$(UNIT_BUILD)/$* bash dv/unit/$*/run.sh $(UNIT_BUILD)/$*

# SEEDED REGRESSION (outside CI)
# Every top-level test on seeds SEED_FIRST to SEEDS on both builds, in parallel. A
# failing run is listed with the command that repeats it.
SEED_FIRST ?= 1
SEEDS ?= 20
REGRESS_DIR = $(TB_BUILD)/regress
REGRESS_SEEDS := $(shell seq $(SEED_FIRST) $(SEEDS))
# Seed by seed, so a run stopped early has every test on its first seeds
REGRESS_RUNS := $(foreach seed,$(REGRESS_SEEDS),$(foreach config,$(TB_CONFIGS),$(foreach test,$(TB_TESTS),$(REGRESS_DIR)/$(config)/$(test).$(seed))))

.PHONY: regress

$(addsuffix .result,$(REGRESS_RUNS)): $(REGRESS_DIR)/%.result: tb-build
	@mkdir -p $(dir $@)
	@rm -f $@
	@config=$(firstword $(subst /, ,$*)); run=$(notdir $*); test=$${run%.*}; seed=$${run##*.}; \
	if $(TB_BUILD)/$$config/Vtb +test=$$test +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +verilator+coverage+file+$(REGRESS_DIR)/$*.dat > $(REGRESS_DIR)/$*.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo fail > $@; \
	fi

regress: $(addsuffix .result,$(REGRESS_RUNS))
	@passed=0; failed=0; \
	for run in $(REGRESS_RUNS); do \
	  if [ "$$(cat $$run.result 2>/dev/null)" = pass ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    config=$$(basename $$(dirname $$run)); name=$$(basename $$run); \
	    test=$${name%.*}; seed=$${name##*.}; \
	    echo "FAIL $$config $$test seed $$seed: $$(grep -m1 '^FAIL' $$run.log || tail -n 1 $$run.log)"; \
	    echo "  $(TB_BUILD)/$$config/Vtb +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "regress: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

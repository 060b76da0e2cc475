# COVERAGE
# The unit testbenches and both top-level models are built once, with line
# coverage and the cover points of dv/cover, and the regular runs of make test
# write the counters. The coverage step merges them and checks every unit and
# every cover point against dv/cover/exclusions.txt. COV_TOGGLE=1 adds toggle
# coverage to every build, outside CI.
COV_DIR = $(abspath $(BUILD))/cov
COV_TOGGLE ?=
COV_VFLAGS = --coverage-line --coverage-user $(if $(COV_TOGGLE),--coverage-toggle)
COV_TYPES := line branch user $(if $(COV_TOGGLE),toggle)
COV_EXCLUSIONS := dv/cover/exclusions.txt

export UNIT_VFLAGS := $(COV_VFLAGS)
export UNIT_COV := 1

.PHONY: coverage

# The step waits for every unit run and every top-level test, passed or not,
# and fails when a run left no data.
coverage: unit $(addsuffix .result,$(TB_RUNS))
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/*.dat $(COV_DIR)/*.info $(COV_DIR)/*.txt
	@status=0; \
	for unit in $(filter-out $(UNIT_NO_COV),$(UNIT_TESTS)); do \
	  found=$$(find $(UNIT_BUILD)/$$unit -name '*.dat' ! -name '*__verFiles.dat' | sort); \
	  if [ -n "$$found" ]; then echo "$$found"; else echo "coverage: no data from unit $$unit" >&2; status=1; fi; \
	done > $(COV_DIR)/files.txt; \
	for run in $(abspath $(TB_RUNS)); do \
	  if [ -f $$run.dat ]; then echo $$run.dat; else echo "coverage: no data from $$run" >&2; status=1; fi; \
	done >> $(COV_DIR)/files.txt; \
	[ $$status -eq 0 ]
	@verilator_coverage --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/files.txt)
	@for type in $(COV_TYPES); do \
	  verilator_coverage --filter-type $$type --write-info $(COV_DIR)/$$type.info $(COV_DIR)/merged.dat; \
	done
	@status=0; \
	python3 scripts/coverage.py --rtl rtl --merged $(COV_DIR)/merged.dat --files $(COV_DIR)/files.txt \
	  --exclusions $(COV_EXCLUSIONS) > $(COV_DIR)/report.txt || status=$$?; \
	cat $(COV_DIR)/report.txt; \
	exit $$status

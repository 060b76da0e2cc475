# COVERAGE (outside CI)
# Every unit test and the top-level suite on both builds, rebuilt with line,
# toggle and functional coverage (the cover points of dv/cover), merged into
# one database with an lcov file per type and a per-unit table in report.txt.
# Verilator has no branch type of its own: the arms of every if and case are
# line points, and the lcov line file carries them as branch records.
COV_DIR = $(abspath $(BUILD))/cov
COV_TYPES := line toggle user

ifneq ($(COV),)
export UNIT_VFLAGS := --coverage-line --coverage-toggle --coverage-user
export UNIT_COV := 1
endif

.PHONY: coverage coverage-report

# The top-level models are the longest builds, so they are started first.
# The tests run with -k, so one failure costs only its own data, and the
# target still fails when a test failed.
coverage:
	mkdir -p $(COV_DIR)
	find $(COV_DIR) \( -name '*.dat' ! -name '*__verFiles.dat' \) -o -name '*.result' | xargs -r rm -f
	rm -f $(COV_DIR)/*.info $(COV_DIR)/report.txt
	+status=0; \
	$(MAKE) -k BUILD=$(COV_DIR) COV=1 tb-build unit tb-test > $(COV_DIR)/tests.log 2>&1 || status=$$?; \
	grep -E '^(top level:|[0-9]+ passed, [0-9]+ failed)|FAIL' $(COV_DIR)/tests.log || true; \
	$(MAKE) coverage-report; \
	[ $$status -eq 0 ] || { echo "coverage: tests failed, see $(COV_DIR)/tests.log"; exit 1; }

# Merge and report on the data already in $(COV_DIR). A top-level test counts
# once its result is written, so a report during a run takes finished tests
# only; a finished test without data is listed in missing.txt.
coverage-report:
	find $(COV_DIR)/unit -name '*.dat' ! -name '*__verFiles.dat' | sort > $(COV_DIR)/files.txt
	rm -f $(COV_DIR)/missing.txt
	touch $(COV_DIR)/missing.txt
	for result in $$(find $(COV_DIR)/tb -name '*.result' | sort); do \
	  if [ -f $${result%.result}.dat ]; then echo $${result%.result}.dat; \
	  else echo $${result%.result} >> $(COV_DIR)/missing.txt; fi; \
	done >> $(COV_DIR)/files.txt
	test -s $(COV_DIR)/files.txt
	verilator_coverage --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/files.txt)
	for type in $(COV_TYPES); do \
	  verilator_coverage --filter-type $$type --write-info $(COV_DIR)/$$type.info $(COV_DIR)/merged.dat; \
	done
	python3 scripts/coverage.py --rtl rtl --dir $(COV_DIR) --files $(COV_DIR)/files.txt \
	  --missing $(COV_DIR)/missing.txt > $(COV_DIR)/report.txt
	cat $(COV_DIR)/report.txt

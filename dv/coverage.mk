# COVERAGE
# The unit testbenches and both top-level models are built once, with line
# coverage and the cover points of dv/cover, and the regular runs of make test
# write the counters. The coverage step merges them and checks every unit and
# every cover point against dv/cover/exclusions.txt. COV_TOGGLE=1 adds toggle
# coverage to every build, outside CI.
COV_DIR = $(abspath $(BUILD))/cov
COV_TOGGLE ?=
COV_VFLAGS = --coverage-line --coverage-user $(if $(COV_TOGGLE),--coverage-toggle)
COV_TYPES := line user $(if $(COV_TOGGLE),toggle)
COV_EXCLUSIONS := dv/cover/exclusions.txt

export UNIT_VFLAGS := $(COV_VFLAGS)
export UNIT_COV := 1

# Line and branch coverage of the small build

COV_BUILD ?= $(BUILD)/cov
COV_JOBS ?= 4
# Compile jobs within one model build, so that the long engine builds do not
# hold the run at one compile at a time
COV_BUILD_JOBS ?= 3

.PHONY: coverage

coverage:
	@mkdir -p $(COV_BUILD)
	COV_JOBS=$(COV_JOBS) COV_BUILD_JOBS=$(COV_BUILD_JOBS) python3 dv/coverage/coverage.py dv/tests.list $(COV_BUILD)

# Line and branch coverage of the small build

COV_BUILD ?= $(BUILD)/cov
COV_JOBS ?= 2

.PHONY: coverage

coverage:
	@mkdir -p $(COV_BUILD)
	COV_JOBS=$(COV_JOBS) python3 dv/coverage/coverage.py dv/tests.list $(COV_BUILD)

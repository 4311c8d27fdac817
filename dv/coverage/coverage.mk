# Line and branch coverage of the small build

COV_BUILD ?= $(BUILD)/cov
COV_JOBS ?= 4
# Compile jobs within one model build, so that the long engine builds do not
# hold the run at one compile at a time
COV_BUILD_JOBS ?= 3
# Limit of one test in seconds. The reopen sweeps run for 1,070 to 1,160 s
# under Verilator on a loaded machine, against 225 to 300 s in the main
# simulator.
COV_TIMEOUT ?= 3600

.PHONY: coverage

coverage:
	@mkdir -p $(COV_BUILD)
	COV_JOBS=$(COV_JOBS) COV_BUILD_JOBS=$(COV_BUILD_JOBS) COV_TIMEOUT=$(COV_TIMEOUT) python3 dv/coverage/coverage.py dv/tests.list $(COV_BUILD)

# Line and branch coverage of the small build

COV_BUILD ?= $(BUILD)/cov
COV_JOBS ?= $(JOBS)
# Limit of one test in seconds
COV_TIMEOUT ?= 3600
COV_LIST ?= $(TEST_LIST)

# One make target a bench build and one a test, the engine benches and the
# most engines first. A test waits for the build of its own bench.
COV_PLAN := $(shell MR_ROOT=$(MR_ROOT) python3 $(MR_ROOT)/dv/coverage/coverage.py plan $(COV_LIST))
COV_MODELS := $(foreach word,$(COV_PLAN),$(if $(findstring :,$(word)),,$(word)))
COV_PAIRS := $(foreach word,$(COV_PLAN),$(if $(findstring :,$(word)),$(word)))
COV_BUILDS := $(addprefix cov-build-,$(COV_MODELS))
COV_ENGINE_BUILDS := $(filter cov-build-tb_top%,$(COV_BUILDS))
COV_RUNS := $(foreach pair,$(COV_PAIRS),cov-run-$(firstword $(subst :, ,$(pair))))
COV_SCRIPT = env COV_TIMEOUT=$(COV_TIMEOUT) python3 $(MR_ROOT)/dv/coverage/coverage.py

.PHONY: coverage coverage-prepare coverage-engine-builds coverage-all $(COV_BUILDS) $(COV_RUNS)

coverage:
	@$(MAKE) --no-print-directory coverage-prepare
	@$(MAKE) --no-print-directory -k -j$(COV_JOBS) coverage-all CHECK_PREPARED=1

coverage-prepare:
	@$(COV_SCRIPT) prepare $(COV_LIST) $(COV_BUILD)

# The compile of a build takes further slots from make's job server
$(COV_BUILDS): cov-build-%: $(if $(CHECK_PREPARED),,coverage-prepare)
	+@$(TIMED) coverage $(COV_SCRIPT) build $(COV_LIST) $(COV_BUILD) $*

$(foreach pair,$(COV_PAIRS),$(eval \
  cov-run-$(firstword $(subst :, ,$(pair))): cov-build-$(lastword $(subst :, ,$(pair)))))

$(COV_RUNS): cov-run-%:
	@$(TIMED) coverage $(COV_SCRIPT) run $(COV_LIST) $(COV_BUILD) $*

coverage-engine-builds: $(COV_ENGINE_BUILDS)
	@:

coverage-all: $(COV_RUNS)
	@$(TIMED) coverage $(COV_SCRIPT) report $(COV_LIST) $(COV_BUILD)

# Meadowlark-RMA build and test entry points

MR_ROOT := $(abspath .)
export MR_ROOT
BUILD ?= $(MR_ROOT)/build
JOBS ?= $(shell nproc)

SMALL_F := rtl/mr_small.f
SMALL_TOP := mr_engine_small

include tools/tools.mk
include syn/synth.mk
include syn/pnr/pnr.mk
include dv/gate/gate.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

.PHONY: all check lint test elab model mutants mutants-equiv corpus clean

all: check

# The test command. Its parts run side by side and share CHECK_JOBS job slots
# through make's job server: each part holds one slot, and its builds, tests
# and proofs take further slots as they come free. Every part runs to its end,
# so one failure does not hide another. Coverage holds the longest builds and
# tests, so it starts first, and the simulator tests and mutants take at most
# half the slots, which leaves room for its builds.
CHECK_PARTS := coverage test mutants lint elab formal
CHECK_JOBS ?= $(shell nproc)
check:
	@$(MAKE) --no-print-directory -k -j$(CHECK_JOBS) $(CHECK_PARTS) \
	  JOBS=$$(( ($(CHECK_JOBS) + 1) / 2 )) COV_JOBS=$(CHECK_JOBS)

# Lint: Verilator -Wall and slang on each shipped build
lint:
	@echo "lint: verilator -Wall on $(SMALL_TOP)"
	verilator --lint-only -Wall rtl/mr_lint.vlt -f $(SMALL_F) --top-module $(SMALL_TOP)
	@echo "lint: slang on $(SMALL_TOP)"
	slang --top $(SMALL_TOP) -f $(SMALL_F) --error-limit 50
	@echo "lint: passed"

# Self-checking unit and top-level tests listed in dv/tests.list
test:
	@mkdir -p $(BUILD)/test
	SIM_RUN='$(SIM_RUN)' SIM_RANDINIT='$(SIM_RANDINIT)' SIM_CACHE='$(SIM_CACHE)' \
	  BUILD_DIR=$(BUILD)/test JOBS=$(JOBS) bash dv/run_tests.sh dv/tests.list
	@echo "test: decoding every captured TX frame"
	find $(BUILD)/test -name '*.pcap' ! -name '*_bad_*' | sort | xargs sh dv/pcap_check.sh

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CHECK) --top $(SMALL_TOP) -f $(SMALL_F) > $(BUILD)/elab/$(SMALL_TOP).log 2>&1 || \
	  { tail -40 $(BUILD)/elab/$(SMALL_TOP).log; exit 1; }
	@echo "elab: $(SMALL_TOP) passed"

# Deliberate test bugs, one test each; MUTANT_UNITS limits the run
MUTANT_UNITS ?=
mutants:
	@mkdir -p $(BUILD)/mutants
	python3 dv/mutants/mutants.py run '$(SIM_RUN)' '$(SIM_ELAB)' dv/tests.list '$(MUTANT_UNITS)'

# Equivalence proofs of surviving mutants alone; MUTANT_IDS limits the run
MUTANT_IDS ?=
mutants-equiv:
	@mkdir -p $(BUILD)/mutants
	python3 dv/mutants/mutants.py equiv '$(MUTANT_IDS)'

# Protocol models, outside CI
MODELS := $(basename $(notdir $(wildcard model/*.m)))
model:
	@mkdir -p $(BUILD)/model
	@for m in $(MODELS); do \
	  echo "model: $$m"; \
	  rumur --output $(BUILD)/model/$$m.c model/$$m.m || exit 1; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$m > $(BUILD)/model/$$m.log 2>&1; rc=$$?; \
	  tail -4 $(BUILD)/model/$$m.log; \
	  grep -q "No error found" $(BUILD)/model/$$m.log && [ $$rc -eq 0 ] || { echo "model: $$m failed"; exit 1; }; \
	done

# Malformed-frame corpus of the receive checks, outside CI (needs scapy)
corpus:
	python3 dv/tests/rx_corpus.py dv/tests/cases/rx_corpus.txt

clean:
	rm -rf $(BUILD)

# Meadowlark-RMA build and test entry points

MR_ROOT := $(abspath .)
export MR_ROOT
BUILD ?= $(MR_ROOT)/build
JOBS ?= $(shell nproc)
TEST_LIST ?= dv/tests.list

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

# The test command. Every test, coverage build and run, mutant row and proof
# is a make target of its own, so that make's job server alone shares the
# CHECK_JOBS slots among them, and make -k runs every part to its end. Each
# part ends in a report target, which fails if any of its jobs failed or left
# no result. The coverage builds of the engine benches start first, because
# they are the longest jobs. The parts' wall and processor times are printed
# at the end.
CHECK_JOBS ?= $(shell nproc)
CHECK_TIMES := $(BUILD)/times
TIMED = python3 $(MR_ROOT)/dv/timed.py record $(CHECK_TIMES)
CHECK_PARTS := coverage-engine-builds formal coverage-all test-all mutants-all lint elab
check:
	@rm -rf $(CHECK_TIMES)
	@$(MAKE) --no-print-directory test-prepare coverage-prepare mutants-prepare
	@$(TIMED) total $(MAKE) --no-print-directory -k -j$(CHECK_JOBS) $(CHECK_PARTS) \
	  CHECK_PREPARED=1; status=$$?; \
	python3 dv/timed.py report $(CHECK_TIMES) total; \
	if [ $$status -eq 0 ]; then echo "check: passed"; else echo "check: FAILED"; fi; \
	exit $$status

# Lint: Verilator -Wall and slang on each shipped build
lint:
	@echo "lint: verilator -Wall on $(SMALL_TOP)"
	$(TIMED) lint verilator --lint-only -Wall rtl/mr_lint.vlt -f $(SMALL_F) --top-module $(SMALL_TOP)
	@echo "lint: slang on $(SMALL_TOP)"
	$(TIMED) lint slang --top $(SMALL_TOP) -f $(SMALL_F) --error-limit 50
	@echo "lint: passed"

# Self-checking unit and top-level tests listed in dv/tests.list, one make
# target each, the tests with the most engines first
TEST_NAMES := $(shell awk '!/^[[:space:]]*(\#|$$)/ { \
  weight = ($$1 ~ /^top_/) ? 2 : 0; \
  for (i = 6; i <= NF; i++) if ($$i ~ /^-GNODES=/) weight = substr($$i, 9) + 0; \
  print weight "\t" $$1 }' $(TEST_LIST) | sort -s -t "$$(printf '\t')" -k1,1nr | cut -f2)
TEST_RUNS := $(addprefix test-run-,$(TEST_NAMES))
TEST_ENV = SIM_RUN='$(SIM_RUN)' SIM_RANDINIT='$(SIM_RANDINIT)' SIM_CACHE='$(SIM_CACHE)' \
  BUILD_DIR=$(BUILD)/test

.PHONY: test-prepare test-all $(TEST_RUNS)

test:
	@$(MAKE) --no-print-directory test-prepare
	@$(MAKE) --no-print-directory -k -j$(JOBS) test-all CHECK_PREPARED=1

test-prepare:
	@$(TEST_ENV) bash dv/run_tests.sh $(TEST_LIST) --prepare

$(TEST_RUNS): test-run-%: $(if $(CHECK_PREPARED),,test-prepare)
	@$(TEST_ENV) $(TIMED) test bash dv/run_tests.sh $(TEST_LIST) --one $*

test-all: $(TEST_RUNS)
	@status=0; \
	$(TEST_ENV) $(TIMED) test bash dv/run_tests.sh $(TEST_LIST) --report || status=1; \
	echo "test: decoding every captured TX frame"; \
	find $(BUILD)/test -name '*.pcap' ! -name '*_bad_*' | sort | \
	  $(TIMED) test xargs sh dv/pcap_check.sh || status=1; \
	exit $$status

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(TIMED) elab $(ELAB_CHECK) --top $(SMALL_TOP) -f $(SMALL_F) > $(BUILD)/elab/$(SMALL_TOP).log 2>&1 || \
	  { tail -40 $(BUILD)/elab/$(SMALL_TOP).log; exit 1; }
	@echo "elab: $(SMALL_TOP) passed"

# Deliberate test bugs, one test each and one make target a row, the rows
# with an equivalence proof first; MUTANT_UNITS limits the run
MUTANT_UNITS ?=
MUTANT_IDS_RUN := $(shell python3 dv/mutants/mutants.py order '$(MUTANT_UNITS)')
MUTANT_RUNS := $(addprefix mutant-,$(MUTANT_IDS_RUN))

.PHONY: mutants-prepare mutants-all $(MUTANT_RUNS)

mutants:
	@$(MAKE) --no-print-directory mutants-prepare
	@$(MAKE) --no-print-directory -k -j$(JOBS) mutants-all CHECK_PREPARED=1

mutants-prepare:
	@MUTANT_BUILD=$(BUILD)/mutants python3 dv/mutants/mutants.py prepare

# A surviving row's proof runs in the same target, and the partitions of the
# proof take further slots from make's job server
$(MUTANT_RUNS): mutant-%: $(if $(CHECK_PREPARED),,mutants-prepare)
	+@MUTANT_BUILD=$(BUILD)/mutants $(TIMED) mutants python3 dv/mutants/mutants.py one $* '$(SIM_RUN)' '$(SIM_ELAB)' $(TEST_LIST)

mutants-all: $(MUTANT_RUNS)
	@MUTANT_BUILD=$(BUILD)/mutants $(TIMED) mutants python3 dv/mutants/mutants.py report '$(MUTANT_UNITS)'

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

# Formal proofs, each of which must end in PASS

FORMAL_SBY := $(sort $(wildcard $(MR_ROOT)/dv/formal/*.sby))
FORMAL_DIR ?= $(BUILD)/formal

.PHONY: formal

# The longest proofs start first, so that under make -j none of them is left
# to run alone at the end
FORMAL_LONG := mr_axi_port mr_issue_window mr_reliability mr_rel_sent mr_commit mr_atomic
FORMAL_ALL := $(basename $(notdir $(FORMAL_SBY)))
FORMAL_NAMES := $(filter $(FORMAL_ALL),$(FORMAL_LONG)) $(filter-out $(FORMAL_LONG),$(FORMAL_ALL))

# Run every proof, side by side under make -j
formal: $(addprefix formal-,$(FORMAL_NAMES))
	@echo "formal: $(words $(FORMAL_NAMES)) proofs passed"

# Run one proof, as in make formal-mr_fifo_ram. TMPDIR is kept short because
# abc can stall on a long one. A proof runs one engine, so it runs with one job
# and away from make's job server.
formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $* started"
	@TMPDIR=/tmp MAKEFLAGS= $(TIMED) formal sby -f -j 1 -d $(FORMAL_DIR)/$* $(MR_ROOT)/dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^PASS' $(FORMAL_DIR)/$*/status 2>/dev/null; then \
	  echo "formal: $* PASS ($$(grep -o 'Elapsed clock time.*' $(FORMAL_DIR)/$*.log | tail -1))"; \
	else \
	  echo "formal: $* FAILED (exit $$rc, log $(FORMAL_DIR)/$*.log)"; \
	  tail -5 $(FORMAL_DIR)/$*.log; \
	  exit 1; \
	fi

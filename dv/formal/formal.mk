# Formal proofs, each of which must end in PASS

FORMAL_SBY := $(sort $(wildcard $(MR_ROOT)/dv/formal/*.sby))
FORMAL_DIR ?= $(BUILD)/formal

.PHONY: formal

FORMAL_NAMES := $(basename $(notdir $(FORMAL_SBY)))

# Run every proof, side by side under make -j
formal: $(addprefix formal-,$(FORMAL_NAMES))
	@echo "formal: $(words $(FORMAL_NAMES)) proofs passed"

# Run one proof, as in make formal-mr_fifo_ram. TMPDIR is kept short because
# abc can stall on a long one.
formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $* started"
	@TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$* $(MR_ROOT)/dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^PASS' $(FORMAL_DIR)/$*/status 2>/dev/null; then \
	  echo "formal: $* PASS ($$(grep -o 'Elapsed clock time.*' $(FORMAL_DIR)/$*.log | tail -1))"; \
	else \
	  echo "formal: $* FAILED (exit $$rc, log $(FORMAL_DIR)/$*.log)"; \
	  tail -5 $(FORMAL_DIR)/$*.log; \
	  exit 1; \
	fi

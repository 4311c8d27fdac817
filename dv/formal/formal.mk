# Formal proofs, each of which must end in PASS

FORMAL_SBY := $(sort $(wildcard $(MR_ROOT)/dv/formal/*.sby))
FORMAL_DIR ?= $(BUILD)/formal

.PHONY: formal

# Run the proofs one at a time. TMPDIR is kept short because abc can stall
# on a long one.
formal:
	@mkdir -p $(FORMAL_DIR)
	@failed=0; \
	for f in $(FORMAL_SBY); do \
	  name=$$(basename $$f .sby); \
	  echo "formal: $$name started"; \
	  TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$$name $$f > $(FORMAL_DIR)/$$name.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS' $(FORMAL_DIR)/$$name/status 2>/dev/null; then \
	    echo "formal: $$name PASS ($$(grep -o 'Elapsed clock time.*' $(FORMAL_DIR)/$$name.log | tail -1))"; \
	  else \
	    echo "formal: $$name FAILED (exit $$rc, log $(FORMAL_DIR)/$$name.log)"; \
	    tail -5 $(FORMAL_DIR)/$$name.log; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal: $$failed failed"; \
	[ $$failed -eq 0 ]

# Run one proof, as in make formal-mr_fifo_ram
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

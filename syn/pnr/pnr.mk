# Layout of the small build, unit by unit

PNR_DIR ?= $(BUILD)/pnr
PNR_CONFIG := $(MR_ROOT)/syn/pnr/config.mk
PNR_SDC := $(MR_ROOT)/syn/pnr/mr_unit.sdc
PNR_CORES ?= 3

# The packer is too large to lay out whole, so its seven sub-units are laid
# out instead, and the RX window is laid out at 8 peers.
PNR_PACKER_UNITS := mr_tx_queues mr_tx_sched mr_tx_form mr_tx_retx mr_tx_build \
  mr_payload_fetch mr_tx_out
PNR_UNITS ?= mr_wqe_decode mr_issue_window mr_axi_port mr_tx_arb mr_wqe_store \
  mr_sq_fetch mr_reliability mr_rx_parser mr_commit mr_regs \
  mr_resp_land mr_responder mr_resp_build mr_atomic mr_rx_window \
  $(PNR_PACKER_UNITS)

# Parameters that differ from a unit's defaults in the small build
PNR_PARAMS_mr_tx_form := REC_W=59
PNR_PARAMS_mr_tx_retx := FID_W=6 REC_W=60
PNR_PARAMS_mr_tx_build := FRAME_W=6 REC_W=60 REQ_W=98
PNR_PARAMS_mr_payload_fetch := FRAME_W=6 REQ_W=98
PNR_PARAMS_mr_rx_window := NUM_PEERS=8

pnr_flow = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  DESIGN_NAME=$(1) WORK_HOME=$(PNR_DIR) MR_SYN_DIR=$(PNR_DIR)/syn MR_PNR_LEF_DIR=$(PNR_DIR)/lef \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)
pnr_results = $(PNR_DIR)/results/asap7/$(1)/base

# The macro models declare the register files, which stay black boxes in the
# reference of the equivalence check
PNR_MACRO_MODELS := $(foreach m,$(MR_MACRO_NAMES),$(MR_ROOT)/syn/models/$(m).v)

.PHONY: pnr pnr-units

define pnr_equivalence
	@echo "pnr: $(1) equivalence"
	-MR_MACRO_NAMES='$(MR_MACRO_NAMES)' MR_MACRO_MODELS='$(PNR_MACRO_MODELS)' \
	  $(EQ_RUN) $(1) $(call pnr_results,$(1))/6_final.v $(PNR_DIR)/eq/$(1) \
	  $(SYN_FILES) $(PNR_PARAMS_$(1)); echo $$? > $(PNR_DIR)/eq/$(1)/status
endef

# Trim the M4 supply stripes of the 128-row register file (see config.mk)
$(PNR_DIR)/lef/fakeregfile_128x64.lef: $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef
	@mkdir -p $(dir $@)
	sed 's/RECT 0\.048 \([0-9.]*\) 8\.312 /RECT 0.096 \1 8.264 /' $< > $@
	@test $$(grep -c 'RECT 0.096 .* 8.264 ' $@) -gt 0 || { echo "pnr: no supply stripe trimmed in $@"; exit 1; }

# Run every unit, then read the reports and the equivalence results
pnr: pnr-units
	sh syn/pnr/pnr_report.sh $(PNR_DIR)/reports/asap7 $(PNR_UNITS)
	@failed=""; for unit in $(PNR_UNITS); do \
	  [ "$$(cat $(PNR_DIR)/eq/$$unit/status 2>/dev/null)" = 0 ] || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: equivalence not proved:$$failed"; exit 1; fi
	@echo "pnr: every unit routed, timed and proved equal"

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

# One unit: synthesis, layout, equivalence of the routed netlist. A failed
# step is left to the report reader, so that the other units still run.
pnr-%: $(PNR_DIR)/lef/fakeregfile_128x64.lef
	@mkdir -p $(PNR_DIR)/syn/$* $(PNR_DIR)/eq/$* $(PNR_DIR)/log
	@rm -rf $(PNR_DIR)/eq/$*/in/st $(call pnr_results,$*) $(PNR_DIR)/reports/asap7/$* $(PNR_DIR)/logs/asap7/$*
	@echo "pnr: $* synthesis"
	SYN_THREADS=$(PNR_CORES) SYN_PARAMS='$(PNR_PARAMS_$*)' SYN_STAGES=$(PNR_DIR)/eq/$*/in/st \
	  $(SYNTH_RUN) $* $(SYN_FILES) $(PNR_SDC) $(PNR_DIR)/syn/$* \
	  > $(PNR_DIR)/syn/$*/$*.log 2>&1 || { tail -20 $(PNR_DIR)/syn/$*/$*.log; exit 1; }
	-$(SYNTH_REPORT) $(PNR_DIR)/syn/$*/$*.log $(MR_MACRO_NAMES) > $(PNR_DIR)/syn/$*/$*.rpt
	@echo "pnr: $* layout"
	-@started=$$(date +%s); \
	$(call pnr_flow,$*) synth > $(PNR_DIR)/log/$*.log 2>&1 && \
	  $(call pnr_flow,$*) -o $(call pnr_results,$*)/1_2_yosys.v \
	  -o $(call pnr_results,$*)/1_2_yosys.sdc finish >> $(PNR_DIR)/log/$*.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/log/$*.log; echo "pnr: $* layout failed"; }; \
	echo "pnr: $* layout took $$(($$(date +%s) - started)) s"
	$(call pnr_equivalence,$*)

# The equivalence check alone, on a unit already laid out
pnr-eq-%:
	$(call pnr_equivalence,$*)

# Gate-level simulation of the synthesized small build

GATE_DIR ?= $(BUILD)/gate
GATE_NETLIST ?= $(SYN_DIR)/$(SMALL_TOP).v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_RVT_MODELS := $(wildcard $(GATE_CELL_DIR)/*RVT*.v)
GATE_LVT_MODELS := $(patsubst $(GATE_CELL_DIR)/%.v,$(GATE_DIR)/cells/%_lvt.v,$(GATE_RVT_MODELS))
GATE_MODELS = $(GATE_RVT_MODELS) $(GATE_LVT_MODELS) $(GATE_CELL_DIR)/empty.v

.PHONY: gate-sim gate-reset gate-netlist

# Synthesis maps to regular and low Vt, and the kit models regular Vt only, so
# the low-Vt models are copies with the cell names changed.
$(GATE_DIR)/cells/%_lvt.v: $(GATE_CELL_DIR)/%.v
	@mkdir -p $(dir $@)
	sed 's/_ASAP7_75t_R\b/_ASAP7_75t_L/g' $< > $@

gate-netlist:
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	@test -n "$(GATE_RVT_MODELS)" || { echo "gate: no cell models in $(GATE_CELL_DIR)"; exit 1; }

# One top-level test with the netlist in place of the RTL
gate-sim: gate-netlist $(GATE_LVT_MODELS)
	@mkdir -p $(GATE_DIR)/put_get.cap
	@echo "gate: top_put_get_s1 on the synthesized netlist"
	$(SIM_RUN) $(GATE_SIM_FLAGS) +define+MR_GATE_LEVEL -f dv/gate/files.f $(GATE_NETLIST) $(GATE_MODELS) \
	  --top tb_top --seed 1 +TEST=put_get +CAPTURE_CHECK +CAPTURE_DIR=$(GATE_DIR)/put_get.cap \
	  > $(GATE_DIR)/put_get.log 2>&1 || { tail -30 $(GATE_DIR)/put_get.log; exit 1; }
	@grep -q "TEST PASSED" $(GATE_DIR)/put_get.log || { tail -30 $(GATE_DIR)/put_get.log; echo "gate: put_get failed"; exit 1; }
	@echo "gate: put_get passed"

# Reset from unknown state: every control output known
gate-reset: gate-netlist $(GATE_LVT_MODELS)
	@mkdir -p $(GATE_DIR)
	@echo "gate: reset from unknown state on the synthesized netlist"
	$(SIM_RUN) $(GATE_SIM_FLAGS) syn/models/fakeregfile_128x64.v syn/models/fakeregfile_64x64.v \
	  dv/gate/tb_gate_reset.sv $(GATE_NETLIST) $(GATE_MODELS) --top tb_gate_reset \
	  > $(GATE_DIR)/reset.log 2>&1 || { tail -30 $(GATE_DIR)/reset.log; exit 1; }
	@grep "^gate reset:" $(GATE_DIR)/reset.log
	@grep -q "TEST PASSED" $(GATE_DIR)/reset.log || { echo "gate: reset failed"; exit 1; }

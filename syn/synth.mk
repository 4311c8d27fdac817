# Synthesis of the small build at the slow corner

include syn/macros.mk

SYN_DIR ?= $(BUILD)/syn
SYN_TOP ?= $(SMALL_TOP)
SYN_FILES ?= $(MR_ROOT)/syn/synth.f
SYN_SDC ?= $(MR_ROOT)/syn/mr_engine_small.sdc
SYN_THREADS ?= 4

# Largest array that may be built from flip-flops
SYN_MEM_MAX_BITS ?= 4096

# Regular Vt is the default set of the layout flow, and low Vt
# is added for the paths that regular Vt cannot close at the slow corner.
# Super-low Vt is left out for its leakage.
SYN_VT ?= R L
SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_STD_LIBS := $(foreach vt,$(SYN_VT), \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_$(vt)VT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_$(vt)VT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_$(vt)VT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_$(vt)VT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_$(vt)VT_SS_nldm_211120.lib.gz)

# Macros go last because the first library sets the time unit
export SYN_LIBS := $(SYN_STD_LIBS) $(MR_MACRO_LIBS)
export SYN_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
export SYN_THREADS SYN_MEM_MAX_BITS

.PHONY: synth

synth:
	@mkdir -p $(SYN_DIR)
	@echo "synth: $(SYN_TOP) at 575 MHz, slow corner, $(SYN_THREADS) threads"
	$(SYNTH_RUN) $(SYN_TOP) $(SYN_FILES) $(SYN_SDC) $(SYN_DIR) > $(SYN_DIR)/$(SYN_TOP).log 2>&1 || \
	  { tail -30 $(SYN_DIR)/$(SYN_TOP).log; exit 1; }
	$(SYNTH_REPORT) $(SYN_DIR)/$(SYN_TOP).log $(MR_MACRO_NAMES) | tee $(SYN_DIR)/$(SYN_TOP).rpt

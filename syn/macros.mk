# Register-file macros behind the RAM wrappers

MR_MACRO_NAMES := fakeregfile_128x64 fakeregfile_64x64
MR_MACRO_LIBS := $(foreach m,$(MR_MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
MR_MACRO_LEFS := $(foreach m,$(MR_MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)

# Commands of the team's simulator and synthesis tool

# Simulation: compile and run one test top
SIM_RUN := poppy sim --timescale 1ns/1ps
# Build cache shared by the tests of one bench configuration, @DIR@ filled in
SIM_CACHE := --cache @DIR@
# Random initial state of one module, @SEED@ and @MODULE@ filled in per test
SIM_RANDINIT := --two-state=random:@SEED@ --two-state-module @MODULE@

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CHECK := gatesyn lint --rules chip --no-latches

# Synthesis: script and report of one top
SYNTH_RUN = gatesyn $(MR_ROOT)/tools/synth.tcl
SYNTH_REPORT = sh $(MR_ROOT)/tools/synth_report.sh

# Elaboration of a test top alone, to tell a build error from a failure
SIM_ELAB := poppy elab --timescale 1ns/1ps

# Layout: the router runs the stock flow in place of OpenROAD
PNR_EXE := $(shell command -v laypnr)

# Equivalence of one routed unit with its RTL
EQ_RUN = sh $(MR_ROOT)/tools/eq_unit.sh

# Gate-level simulation: cell timing left out, the netlist starts from X
GATE_SIM_FLAGS := -nospecify

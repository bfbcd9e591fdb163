# Commands of the team's simulator, synthesis, layout and equivalence tools.

SIM ?= poppy sim
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)
SIM_NETLIST_OPTS = -nospecify

ELAB ?= gatesyn lint --top lrp_top --rules chip --no-latches

SYNTH ?= gatesyn
SYNTH_SCRIPT = tools/synth.tcl

PNR_EXE ?= /usr/local/bin/laypnr
EQUIV ?= eqcheck

export SIM

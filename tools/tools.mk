# Commands of the team's simulator, synthesis, layout and equivalence tools.

# One thread a run: each test is one job of the runners, and the simulator's own threads took
# about half again as much CPU for the same case with little gain in wall time
SIM_RUN_OPTS = --threads 1 --build-threads 1
SIM ?= poppy sim $(SIM_RUN_OPTS)
# Gate-level runs are few and long, so they keep the simulator's threads
SIM_GLS ?= poppy sim
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)
SIM_NETLIST_OPTS = -nospecify

# SV-276 (a read that can pass the end of an array) fails the check, since lint only warns of it
ELAB ?= sh -c 'log=$$(gatesyn lint --top lrp_top --rules chip --no-latches "$$@" 2>&1); \
	code=$$?; echo "$$log"; test $$code -eq 0 && ! echo "$$log" | grep -q "SV-276"' elab

SYNTH ?= gatesyn
SYNTH_SCRIPT = tools/synth.tcl
SYNTH_THREADS ?= $(shell nproc)
export SYNTH_THREADS

PNR_EXE ?= /usr/local/bin/laypnr
EQUIV ?= eqcheck
EQUIV_SCRIPT = tools/equiv.sh

export SIM SIM_RUN_OPTS

# Top-level case runner; {seed} is replaced per run
SIM_CMD = $(SIM) -F dv/top/files.f --top tb_lrp_top --timescale 1ns/1ps --seed {seed}
SIM_XINIT_ARGS = $(call SIM_RANDOM_INIT,{seed},lrp_top)
# Four-state top-level run: the simulator starts every variable unknown by default, so a case
# that starts unreset needs no option for it
SIM_XSTART_ARGS =
export SIM_CMD SIM_XINIT_ARGS SIM_XSTART_ARGS

# Final layout checks that use the router's own commands, sourced by syn/corner_report.tcl
PNR_CHECKS_TCL = $(abspath tools/pnr_checks.tcl)
export PNR_CHECKS_TCL

# Build, check and test entry points. The README says which of them CI runs.

include tools/tools.mk

BUILD ?= build
RTL_LIST := rtl/lrp.f
TOP := lrp_top
JOBS ?= $(shell nproc)
PYTHON ?= python3

.PHONY: all lint lint-verilator lint-slang test test-unit test-top test-four-state \
	test-four-state-full elab formal \
	formal-bugs regs-bugs mutants mutants-equiv coverage coverage-select synth pnr pnr-one equiv gls clean ci

all: lint elab test

# LINT
lint: lint-verilator lint-slang
	$(PYTHON) rtl/gen/gen_ecc_matrix.py --check

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -F $(RTL_LIST)
	verilator --lint-only -Wall --top-module $(TOP) -DLRP_ASAP7_MACROS rtl/lint/waivers.vlt \
		-F $(RTL_LIST) -F rtl/asap7/asap7.f

lint-slang:
	slang --top $(TOP) -F $(RTL_LIST)
	slang --top $(TOP) -DLRP_ASAP7_MACROS -F $(RTL_LIST) -F rtl/asap7/asap7.f

# TESTS
test:
	$(PYTHON) dv/scripts/run_tests.py dv/tests.txt --jobs $(JOBS) --build $(BUILD)/tests

test-unit:
	$(PYTHON) dv/scripts/run_tests.py dv/tests.txt --jobs $(JOBS) --build $(BUILD)/tests \
		--only $(TESTS)

# FOUR-STATE TOP LEVEL
# Top-level cases again, started unreset from the unknown state: in CI the cases of the list,
# before a release every top-level case
TOP_TESTS = $(shell awk '/^top_/ {print $$1}' dv/tests.txt)
FOUR_STATE_TESTS = $(shell awk '/^top_/ {print $$1}' dv/four_state_tests.txt)

test-four-state:
	TOP_FOUR_STATE=1 $(PYTHON) dv/scripts/run_tests.py dv/tests.txt --jobs $(JOBS) \
		--build $(BUILD)/four-state --only $(FOUR_STATE_TESTS) --require

test-four-state-full:
	TOP_FOUR_STATE=1 $(PYTHON) dv/scripts/run_tests.py dv/tests.txt --jobs $(JOBS) \
		--build $(BUILD)/four-state-full --only $(TOP_TESTS)

# ELABORATION CHECK
elab:
	$(ELAB) -F $(RTL_LIST)

# SYNTHESIS
# SYNTH_TOP picks a unit; each top writes its reports and netlist under its own name.
SYNTH_TOP ?= $(TOP)
SYNTH_LISTS := $(RTL_LIST) rtl/asap7/asap7.f

synth:
	$(SYNTH) $(SYNTH_SCRIPT) $(SYNTH_TOP) "$(SYNTH_LISTS)" syn/lrp_top.sdc $(BUILD)/synth \
		LRP_ASAP7_MACROS
	$(PYTHON) syn/read_reports.py synth $(BUILD)/synth $(SYNTH_TOP)

# LAYOUT
# The block is far past 40,000 cells, so it is laid out unit by unit, each unit alone from one
# configuration and SDC and from the block's netlist of make synth. Two units are laid out at
# reduced sizes from netlists of their own, which this target synthesizes first: the histogram
# unit at 8 channels and the spatial filter with a ring of 7 slots. Each unit leaves its log and
# status in $(BUILD)/pnr, and the target fails if any unit misses a layout gate.
UNITS := lrp_shot lrp_zoom lrp_range lrp_peak lrp_ingress lrp_regs lrp_bgest lrp_spatial lrp_hist lrp_out \
	lrp_mf lrp_adapt
# The three longest layouts start first
PNR_FIRST := lrp_spatial lrp_hist lrp_regs
PNR_UNITS ?= $(PNR_FIRST) $(filter-out $(PNR_FIRST),$(UNITS))
PNR_JOBS ?= 3
PNR_CORES ?= 3
PNR_BLOCK_NETLIST ?= $(BUILD)/synth/$(TOP).v
PNR_PARAMETERS_lrp_hist := ChannelCount=8
PNR_PARAMETERS_lrp_spatial := ColsLimit=2
PNR_REDUCED = $(BUILD)/pnr/reduced

pnr:
	@test -f $(PNR_BLOCK_NETLIST) || { echo "FAIL pnr: no block netlist $(PNR_BLOCK_NETLIST)"; exit 1; }
	@newer=$$(find rtl syn/lrp_top.sdc $(SYNTH_SCRIPT) -type f -newer $(PNR_BLOCK_NETLIST) \
		-print -quit) && test -z "$$newer" || { echo "FAIL pnr: the block netlist is older than" \
		"the RTL, the SDC or the synthesis script ($$newer)"; exit 1; }
	@mkdir -p $(BUILD)/pnr && rm -f $(addprefix $(BUILD)/pnr/,$(addsuffix .status,$(PNR_UNITS)))
	@$(MAKE) --no-print-directory -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS))
	@status=0; for unit in $(PNR_UNITS); do \
		if [ ! -f $(BUILD)/pnr/$$unit.status ]; then \
			echo "FAIL $$unit: the layout left no status"; status=1; continue; fi; \
		read code seconds extra < $(BUILD)/pnr/$$unit.status; \
		echo "$$unit: exit $$code after $$seconds s"; \
		grep -a -e '^| setup WNS at WC' -e '^| hold WNS at BC' -e '^| DRC after route' \
			-e '^| wiring faults' -e '^| ports or endpoints' -e '^nets .*without a wire' \
			-e '^PASS ' -e '^FAIL ' $(BUILD)/pnr/$$unit.log | sed 's/^/  /'; \
		[ "$$code" = 0 ] || status=1; \
		[ -z "$$extra" ] && [ "$$seconds" -ge 0 ] 2>/dev/null \
			|| { echo "FAIL $$unit: status not understood"; status=1; }; \
		grep -aq "^PASS $$unit: every pnr gate is met" $(BUILD)/pnr/$$unit.log \
			&& ! grep -aq '^FAIL ' $(BUILD)/pnr/$$unit.log \
			|| { echo "FAIL $$unit: no pass line of the layout gates, or a FAIL line"; status=1; }; \
	done; exit $$status

pnr-unit-%:
	@mkdir -p $(BUILD)/pnr
	@start=$$(date +%s); $(MAKE) --no-print-directory pnr-one PNR_TOP=$* > $(BUILD)/pnr/$*.log 2>&1; \
		code=$$?; echo "$$code $$(( $$(date +%s) - start ))" > $(BUILD)/pnr/$*.status; \
		echo "$* laid out with exit $$code after $$(( $$(date +%s) - start )) s"

# One unit, or any module of the netlist, named by PNR_TOP. A reduced netlist is reported against
# the synthesis gates but not held to them, since make synth signs off the margin on the full block.
PNR_TOP ?= $(TOP)
PNR_NETLIST ?= $(if $(PNR_PARAMETERS_$(PNR_TOP)),$(PNR_REDUCED)/$(PNR_TOP).v,$(PNR_BLOCK_NETLIST))
PNR_DIR = $(abspath $(BUILD)/pnr/$(PNR_TOP))

pnr-one:
ifneq ($(PNR_PARAMETERS_$(PNR_TOP)),)
	SYNTH_PARAMETERS="$(PNR_PARAMETERS_$(PNR_TOP))" SYNTH_THREADS=$(PNR_CORES) $(SYNTH) \
		$(SYNTH_SCRIPT) $(PNR_TOP) "$(SYNTH_LISTS)" syn/lrp_top.sdc $(PNR_REDUCED) LRP_ASAP7_MACROS
	$(PYTHON) syn/read_reports.py synth $(PNR_REDUCED) $(PNR_TOP) 2>&1 | sed 's/^/reduced netlist: /'
endif
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	$(MAKE) -j1 -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
		PNR_SYN_DIR=$(abspath syn) PNR_TOP=$(PNR_TOP) PNR_NETLIST=$(abspath $(PNR_NETLIST)) \
		WORK_HOME=$(PNR_DIR) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)
	status=0; \
	$(PYTHON) syn/read_reports.py pnr $(PNR_DIR) $(PNR_TOP) || status=1; \
	$(PYTHON) syn/routed_nets.py $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.def || status=1; \
	exit $$status

# EQUIVALENCE
# Each unit of the block's netlist is proved against its own RTL. The whole block, even with the
# stages of synthesis as hints, found no answer within 50 minutes, so it is not in the default list.
EQUIV_TOPS ?= $(UNITS)
EQUIV_NETLIST ?= $(BUILD)/synth/lrp_top.v
EQUIV_STAGES ?= -

equiv:
	status=0; for top in $(EQUIV_TOPS); do \
		$(EQUIV_SCRIPT) $$top $(EQUIV_NETLIST) $(EQUIV_STAGES) $(BUILD)/equiv/$$top $(SYNTH_LISTS) \
			|| status=1; \
	done; exit $$status

# GATE-LEVEL SIMULATION
# Top-level cases on the synthesized netlist with the platform's cell models, started from the
# unknown state with the first reset late, as in the four-state top-level run. Every output must
# be known once the reset is released, idle payload included. The histogram preload and backdoor
# force or reach into the bank RAM wrappers, which the netlist no longer has, so stand-ins that
# fail any preload, planted fault or peek take their place. ecc_inject sets its flips through
# ECC_INJECT instead, so it carries the corrected and uncorrectable paths to the netlist.
GLS_NETLIST ?= $(BUILD)/synth/lrp_top.v
GLS_CASES ?= coarse_basic dma_slverr packed_zeros ecc_inject
GLS_DIR = $(abspath $(BUILD)/gls)
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gls:
	mkdir -p $(GLS_DIR)
	{ printf '%s\n' $(abspath rtl/lrp_pkg.sv rtl/lrp_regs_pkg.sv $(GLS_NETLIST)) \
		$(abspath syn/models/fakeregfile_128x64.sv syn/outputs_known.sv) $(GLS_CELLS); \
		grep -v '^-F' dv/top/files.f | sed 's|^tb_lrp_hist_preload\.sv$$|tb_lrp_hist_preload_netlist.sv|' \
		| sed 's|^tb_lrp_hist_backdoor\.sv$$|tb_lrp_hist_backdoor_netlist.sv|' \
		| sed 's|^|$(abspath dv/top)/|'; } > $(GLS_DIR)/files.f
	status=0; for case in $(GLS_CASES); do \
		PYTHONPATH=dv/model $(PYTHON) -m lrp_model.gen $$case $(GLS_DIR)/$$case || exit 1; \
		TOP_FOUR_STATE=1 SIM_CMD="$(SIM_GLS) -f $(GLS_DIR)/files.f --top tb_lrp_top --timescale 1ns/1ps \
			$(SIM_NETLIST_OPTS) --seed {seed}" bash dv/top/run_case.sh $(GLS_DIR)/$$case 1 || status=1; \
		grep -a 'outputs_known: .*unknown' $(GLS_DIR)/$$case/obs/sim.log; \
		grep -aq '^outputs_known: 0 cycles .*, of [1-9][0-9]* checked' $(GLS_DIR)/$$case/obs/sim.log \
			|| status=1; \
	done; exit $$status

# FORMAL
formal:
	$(PYTHON) dv/scripts/run_formal.py formal $(BUILD)/formal --jobs $(JOBS)

# Deliberate test bugs on copies of the RTL, against the proof across units, the proofs of the
# spatial ring, the AUTO tables, the dump packer, the DMA pass binding, the histogram code and the
# histogram banks, and their testbenches
formal-bugs:
	$(PYTHON) formal/cfgchain/plant.py $(BUILD)/formal-bugs
	$(PYTHON) formal/spatial/plant.py $(BUILD)/formal-bugs/spatial
	$(PYTHON) formal/adapt/plant.py $(BUILD)/formal-bugs/adapt
	$(PYTHON) formal/compress/plant.py $(BUILD)/formal-bugs/compress
	$(PYTHON) formal/dma/plant.py $(BUILD)/formal-bugs/dma
	$(PYTHON) formal/ecc/plant.py $(BUILD)/formal-bugs/ecc
	$(PYTHON) formal/hist/plant.py $(BUILD)/formal-bugs/hist

# Deliberate test bugs on copies of the register file, against its unit testbench
regs-bugs:
	$(PYTHON) dv/unit/regs/plant.py $(BUILD)/regs-bugs

# MUTANTS
mutants:
	$(PYTHON) dv/mutants/run_mutants.py dv/mutants/mutants.csv $(BUILD)/mutants --jobs $(JOBS) \
		$(MUTANT_ARGS)

mutants-equiv:
	$(PYTHON) dv/mutants/prove_equivalent.py $(BUILD)/mutants-equiv --jobs $(JOBS) \
		$(shell grep -o '^[0-9]*' dv/mutants/equivalent.txt)

# COVERAGE
# The tests marked run in the list, and every test that it does not name yet. The list comes
# from coverage-select, which runs every test and is not part of CI.
COVERAGE_LIST := dv/coverage_tests.txt

# A top-level case runs about five times as long in the coverage build as in the simulator, and
# top_ambient_wide_gate_long took 1,675 s of wall time on a loaded machine, so each test is given an
# hour. The cycle watchdog of each testbench still ends a hung run.
coverage:
	$(PYTHON) dv/scripts/coverage.py dv/tests.txt --jobs $(JOBS) --build $(BUILD)/coverage \
		--list $(COVERAGE_LIST) --timeout 3600

# The full run is given four hours of wall time per test, because on a shared machine a case
# can take many times its CPU time. The cycle watchdog of each testbench still ends a hung run.
coverage-select:
	$(PYTHON) dv/scripts/coverage.py dv/tests.txt --jobs $(JOBS) --build $(BUILD)/coverage-full \
		--timeout 14400
	$(PYTHON) dv/scripts/coverage_select.py dv/tests.txt $(BUILD)/coverage-full $(COVERAGE_LIST)

# CONTINUOUS INTEGRATION
# Run with make -j. Every runner takes a slot of the job server for each of its jobs, so the
# steps run side by side and together keep to the -j count.
CI_STEPS := coverage test test-four-state mutants formal mutants-equiv lint elab

ci: $(addprefix ci-,$(CI_STEPS))
	@echo $(CI_STEPS) > $(BUILD)/ci/steps

ci-%:
	@mkdir -p $(BUILD)/ci && rm -f $(BUILD)/ci/$*.status
	@start=$$(date +%s); $(MAKE) --no-print-directory $* > $(BUILD)/ci/$*.log 2>&1; \
		status=$$?; echo "$$status $$start $$(date +%s)" > $(BUILD)/ci/$*.status; \
		times >> $(BUILD)/ci/$*.status; \
		echo "$* ended with exit $$status after $$(( $$(date +%s) - start )) s"

clean:
	rm -rf $(BUILD)

# Build, check and test entry points. The README says which of them CI runs.

include tools/tools.mk

BUILD ?= build
RTL_LIST := rtl/lrp.f
TOP := lrp_top
JOBS ?= $(shell nproc)
PYTHON ?= python3

.PHONY: all lint lint-verilator lint-slang test test-unit test-top test-four-state elab formal mutants \
	mutants-equiv coverage synth pnr clean

all: lint elab test

# LINT
lint: lint-verilator lint-slang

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
# Every top-level case again, started unreset from the unknown state
TOP_TESTS = $(shell awk '/^top_/ {print $$1}' dv/tests.txt)

test-four-state:
	TOP_FOUR_STATE=1 $(PYTHON) dv/scripts/run_tests.py dv/tests.txt --jobs $(JOBS) \
		--build $(BUILD)/four-state --only $(TOP_TESTS)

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

# FORMAL
formal:
	$(PYTHON) dv/scripts/run_formal.py formal $(BUILD)/formal

# MUTANTS
mutants:
	$(PYTHON) dv/mutants/run_mutants.py dv/mutants/mutants.csv $(BUILD)/mutants $(MUTANT_ARGS)

# COVERAGE
coverage:
	$(PYTHON) dv/scripts/coverage.py dv/tests.txt --jobs $(JOBS) --build $(BUILD)/coverage

clean:
	rm -rf $(BUILD)

mutants-equiv:
	$(PYTHON) dv/mutants/prove_equivalent.py $(BUILD)/mutants-equiv $(shell grep -o '^[0-9]*' dv/mutants/equivalent.txt)

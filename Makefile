# Dillon-DEMOD build: lint, test, elab, synth

include tools/tools.mk

BUILD ?= build
FLISTS = rtl/dln_large.f rtl/dln_small.f
export SIM_CMD SIM_ELAB_CMD

.PHONY: all lint test elab synth mutants mutants-ci clean

all: lint test elab

lint:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/dln_large.f --top-module dln_top
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/dln_small.f --top-module dln_top
	slang -q --top dln_top -f rtl/dln_large.f
	slang -q --top dln_top -f rtl/dln_small.f

test:
	python3 dv/py/check_header.py
	python3 dv/run_tests.py --build $(BUILD)/test

elab:
	$(MAKE) -f tools/elab.mk BUILD=$(BUILD)

synth:
	$(MAKE) -f tools/synth.mk BUILD=$(BUILD)

mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants

mutants-ci:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --units dv/mutants/ci_units.list

clean:
	rm -rf $(BUILD)

# Dillon-DEMOD build: lint, test, elab, synth

include tools/tools.mk

BUILD ?= build
FLISTS = rtl/dln_large.f rtl/dln_small.f
export SIM_CMD SIM_RANDOM_START SIM_ELAB_CMD SIM_ERROR_LINE

.PHONY: all lint test test-long crosscheck elab synth pnr pnr-units pnr-unit pnr-small-units gates formal mutants mutants-equiv coverage clean

all: lint test elab

lint:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/dln_large.f --top-module dln_top
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/dln_small.f --top-module dln_top
	slang -q --top dln_top -f rtl/dln_large.f
	slang -q --top dln_top -f rtl/dln_small.f

test: crosscheck
	python3 dv/py/check_header.py
	python3 dv/run_tests.py --build $(BUILD)/test

# the 32K runs that do not fit in CI's time
test-long:
	python3 dv/run_tests.py --list dv/tests_long.list --build $(BUILD)/test-long

# the reference model's vectors, made afresh and checked against NumPy
CROSSCHECK_SEEDS = 1 2 3 4 5 6 7 8

crosscheck:
	rm -rf $(BUILD)/crosscheck
	set -e; for seed in $(CROSSCHECK_SEEDS); do \
	  mkdir -p $(BUILD)/crosscheck/$$seed; \
	  $(subst {plusargs},+SEED=$$seed +SKIP_ESTIMATORS +EXPORT_DIR=$(BUILD)/crosscheck/$$seed,$(subst {seed},$$seed,$(subst {top},tb_model,$(subst {flist},dv/top/model.f,$(SIM_CMD))))) \
	    > $(BUILD)/crosscheck/$$seed.log 2>&1 || { tail -5 $(BUILD)/crosscheck/$$seed.log; exit 1; }; \
	done
	python3 dv/py/crosscheck.py $(addprefix $(BUILD)/crosscheck/,$(CROSSCHECK_SEEDS))

elab:
	$(MAKE) -f tools/elab.mk BUILD=$(BUILD) all

synth:
	$(MAKE) -f tools/synth.mk BUILD=$(BUILD) all

# layout and sign-off, outside CI: the small build whole, the large build unit by unit
PNR_UNITS = dln_fe dln_pre dln_sig dln_gi dln_sync dln_fft dln_pmap dln_chest dln_trk dln_fdi dln_csr

pnr:
	$(MAKE) -f tools/pnr.mk BUILD=$(BUILD) RUN=small pnr

pnr-units:
	status=0; for unit in $(PNR_UNITS); do $(MAKE) -f tools/pnr.mk BUILD=$(BUILD) RUN=$$unit pnr || status=1; done; exit $$status

# one unit of the large build (make pnr-unit UNIT=dln_fe)
pnr-unit:
	$(MAKE) -f tools/pnr.mk BUILD=$(BUILD) RUN=$(UNIT) pnr

# the small build with its units kept as modules, proved unit by unit
pnr-small-units:
	$(MAKE) -f tools/pnr.mk BUILD=$(BUILD) RUN=small_units pnr

gates:
	$(MAKE) -f tools/pnr.mk BUILD=$(BUILD) gates

mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants

# equivalence proofs of the surviving rows that dv/mutants/equiv.list names
mutants-equiv:
	python3 dv/mutants/equiv.py --build $(BUILD)/mutants-equiv

clean:
	rm -rf $(BUILD)

# proofs at small sizes; each sby task writes its folder under $(BUILD)/formal
FORMAL_JOBS = fft/fft_banks.sby:prove fdi/fdi_out.sby:prove fdi/fdi_noloss.sby:ready fdi/fdi_noloss.sby:burst \
  fdi/fdi_noloss.sby:throttle fdi/fdi_noloss.sby:random

formal:
	mkdir -p $(BUILD)/formal
	set -e; for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job##*:}; \
	  (cd dv/formal/$$(dirname $$file) && sby -f -d $(CURDIR)/$(BUILD)/formal/$$(basename $$file .sby)_$$task \
	    $$(basename $$file) $$task); \
	done

# line, branch and cover-point counts of the coverage set in Verilator, one build per test bench
COVERAGE_LIST = dv/tests_coverage.list
COVERAGE_JOBS ?= $(shell nproc)

coverage:
	rm -rf $(BUILD)/coverage
	python3 dv/run_tests.py --coverage --select $(COVERAGE_LIST) --jobs $(COVERAGE_JOBS) --build $(BUILD)/coverage
	python3 dv/py/coverage_report.py --tests $(COVERAGE_LIST) $(BUILD)/coverage/coverage

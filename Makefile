# Gresik-SCL build and check targets.

BUILD   ?= build
BUILDS  := large small
TOP     := gsk_top
FLIST   := rtl/gsk.f
PYTEST  ?= python3 -m pytest
JOBS    ?= $(shell nproc)

define_large :=
define_small := GSK_BUILD_SMALL

.PHONY: all lint test coverage elab formal mutants mutant-proofs mutant-runs bler synth clean

all: lint test elab

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) -f $(FLIST) \
	  $(if $(define_$*),+define+$(define_$*))
	slang --top $(TOP) -f $(FLIST) --error-limit 50 \
	  $(if $(define_$*),-D $(define_$*))

# TESTS
# Every testbench is built with coverage counters, and each run leaves its data file, so
# make coverage only merges and reports what the last make test left.
COVERAGE_DIR := $(abspath $(BUILD))/coverage

test:
	rm -rf $(COVERAGE_DIR)
	mkdir -p $(COVERAGE_DIR)
	GSK_COVERAGE_DATA=$(COVERAGE_DIR)/data $(PYTEST) -n $(JOBS) --durations=20 \
	  --junitxml=$(COVERAGE_DIR)/tests.xml dv

# COVERAGE
coverage:
	python3 dv/coverage/report.py --data $(COVERAGE_DIR)/data --out $(COVERAGE_DIR)

# ELABORATION CHECK
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab-$*
	GSK_FLIST=$(FLIST) GSK_TOP=$(TOP) GSK_DEFINE=$(define_$*) \
	  yosys -q -l $(BUILD)/elab-$*/yosys.log -c syn/elab.tcl

# PROOFS
FORMAL := dv/formal/tracker/tracker.sby dv/formal/path_mgr/bank_table.sby dv/formal/path_mgr/path_mgr.sby

formal:
	mkdir -p $(BUILD)/formal
	for sby in $(FORMAL); do \
	  (cd $$(dirname $$sby) && sby -f --prefix $(abspath $(BUILD))/formal/$$(basename $$sby .sby) \
	    $$(basename $$sby)) || exit 1; done

# MUTANTS (units whose tests pass)
MUTANT_UNITS := host ingest sched rate_rec planner datapath path_mgr crc_sel dma err enc

mutants:
	python3 dv/mutants/mutants.py run --jobs $(JOBS) $(MUTANT_UNITS)

# The same rows in two parts, so that CI can prove the equivalent rows beside the tests
mutant-proofs:
	python3 dv/mutants/mutants.py run --only proofs --jobs $(JOBS) $(MUTANT_UNITS)

mutant-runs:
	python3 dv/mutants/mutants.py run --only runs --jobs $(JOBS) $(MUTANT_UNITS)

# OUTSIDE CI
bler:
	python3 dv/bler/run_bler.py

synth:
	$(MAKE) -C syn synth

clean:
	rm -rf $(BUILD)

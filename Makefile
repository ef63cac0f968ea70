# Gresik-SCL build and check targets.

BUILD   ?= build
BUILDS  := large small
TOP     := gsk_top
FLIST   := rtl/gsk.f
PYTEST  ?= python3 -m pytest
JOBS    ?= $(shell nproc)

define_large :=
define_small := GSK_BUILD_SMALL

.PHONY: all lint test coverage elab formal mutants mutant-proofs mutant-runs bler synth pnr gl gl-sim \
        gl-x clean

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
	python3 dv/mutants/mutants.py run --directed --jobs $(JOBS) $(MUTANT_UNITS)

# The same rows in two parts, so that CI can prove the equivalent rows beside the tests
mutant-proofs:
	python3 dv/mutants/mutants.py run --only proofs --jobs $(JOBS) $(MUTANT_UNITS)

mutant-runs:
	python3 dv/mutants/mutants.py run --only runs --jobs $(JOBS) $(MUTANT_UNITS)
	python3 dv/mutants/mutants.py run --only runs --directed --jobs $(JOBS) $(MUTANT_UNITS)

# OUTSIDE CI
bler:
	python3 dv/bler/run_bler.py

synth:
	$(MAKE) -C syn synth

# LAYOUT
# Units up to 40,000 cells are laid out whole at the large build, and the planner and
# rate recovery whole at the reduced configuration. The scheduler, the encoder and the
# core stay past 40,000 cells even reduced, so their submodules are laid out one by one,
# and then the encoder, the core and gsk_top with those parts cut out, so that the logic
# of their own is laid out as well.
# Runs go one at a time, and a failing unit does not stop the others.
PNR_SHELLS  := gsk_enc gsk_core gsk_top
PNR_UNITS   := gsk_err_ctrl gsk_dma gsk_cand_buf gsk_rate_recovery gsk_planner gsk_host \
               gsk_sched_dispatch gsk_sched_cands gsk_sched_jobs \
               gsk_sequencer gsk_psum gsk_node_unit gsk_enc_rm gsk_path_ctrl \
               gsk_enc_front gsk_step_engine $(PNR_SHELLS)
PNR_REDUCED := gsk_rate_recovery gsk_planner gsk_sequencer gsk_psum gsk_node_unit \
               gsk_enc_rm gsk_path_ctrl gsk_enc_front gsk_step_engine

# The candidate buffer's detailed routing passed 10 GB on four threads, so it runs on two.
PNR_TWO_THREADS := gsk_cand_buf

pnr_build = $(if $(filter $(1),$(PNR_REDUCED)),reduced,large)
pnr_shell = $(if $(filter $(1),$(PNR_SHELLS)),1,0)
pnr_work  = $(abspath $(BUILD))/pnr/$(1)$(if $(filter $(1),$(PNR_SHELLS)),_own)_$(call pnr_build,$(1))

pnr:
	@failed=; for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr-$$unit || failed="$$failed $$unit"; done; \
	  if [ -n "$$failed" ]; then echo "layout failed:$$failed"; exit 1; fi

pnr-%:
	$(MAKE) -C syn pnr GSK_SYN_TOP=$* GSK_SYN_BUILD=$(call pnr_build,$*) \
	  GSK_SYN_SHELL=$(call pnr_shell,$*) PNR_WORK=$(call pnr_work,$*) \
	  $(if $(filter $*,$(PNR_TWO_THREADS)),PNR_CORES=2)

pnr-check-%:
	$(MAKE) -C syn pnr-check GSK_SYN_TOP=$* GSK_SYN_BUILD=$(call pnr_build,$*) \
	  GSK_SYN_SHELL=$(call pnr_shell,$*) PNR_WORK=$(call pnr_work,$*)

# GATE LEVEL
# The netlist is gsk_top at the reduced configuration, synthesized by the flow.
GL_WORK    := $(abspath $(BUILD))/gl
# The top keeps its core as a black box, so the core's own netlist is simulated with it.
GL_NETLIST := $(GL_WORK)/syn/results/asap7/gsk_top_reduced/base/1_2_yosys.v
GL_CORE    := $(abspath $(BUILD))/syn/gsk_core_reduced/results/asap7/gsk_core_reduced/base/1_2_yosys.v
GL_ENV     := GSK_GL_NETLIST=$(GL_NETLIST) GSK_GL_CORE_NETLIST=$(GL_CORE)

gl: gl-sim gl-x

$(GL_NETLIST): $(shell cat $(FLIST)) syn/config.mk
	$(MAKE) -C syn synth GSK_SYN_TOP=gsk_top GSK_SYN_BUILD=reduced WORK=$(GL_WORK)/syn \
	  SYN_HOME=$(abspath $(BUILD))/syn

gl-sim: $(GL_NETLIST)
	$(GL_ENV) $(PYTEST) dv/gl/gl_runs.py -k "decode"

gl-x: $(GL_NETLIST)
	$(GL_ENV) $(PYTEST) dv/gl/gl_runs.py -k "from_x"

clean:
	rm -rf $(BUILD)

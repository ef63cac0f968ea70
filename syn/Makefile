SHELL         := /bin/bash
GSK_ROOT      ?= $(abspath ..)
GSK_SYN_TOP   ?= gsk_top
GSK_SYN_BUILD ?= large
GSK_SYN_FLIST ?= rtl/gsk.f
GSK_SYN_SHELL ?= 0
SYN_HOME      ?= $(GSK_ROOT)/build/syn
WORK          ?= $(SYN_HOME)/$(GSK_SYN_TOP)_$(GSK_SYN_BUILD)
RESULTS       := $(WORK)/results/asap7/$(GSK_SYN_TOP)_$(GSK_SYN_BUILD)/base
FLOW          := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(GSK_ROOT)/syn/config.mk \
                 WORK_HOME=$(WORK) GSK_ROOT=$(GSK_ROOT) GSK_SYN_TOP=$(GSK_SYN_TOP) \
                 GSK_SYN_BUILD=$(GSK_SYN_BUILD) GSK_SYN_FLIST="$(GSK_SYN_FLIST)" \
                 NUM_CORES=$(shell nproc)
PLATFORM_LIB  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS     := $(wildcard $(PLATFORM_LIB)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
                 $(wildcard $(PLATFORM_LIB)/fake*.lib)

# DECODER CORE
# gsk_top keeps its cores as black boxes. The core is synthesized once in its own run and
# both netlists are linked for timing, because the flat large build does not finish.
CORE_WORK     := $(SYN_HOME)/gsk_core_$(GSK_SYN_BUILD)
CORE_NETLIST  ?= $(CORE_WORK)/results/asap7/gsk_core_$(GSK_SYN_BUILD)/base/1_2_yosys.v

# LAYOUT
# Other work shares the machine, so a layout runs on four threads at most.
PNR_NAME      := $(GSK_SYN_TOP)$(if $(filter 1,$(GSK_SYN_SHELL)),_own)_$(GSK_SYN_BUILD)
PNR_WORK      ?= $(GSK_ROOT)/build/pnr/$(PNR_NAME)
PNR_CORES     ?= 4
PNR_FLOW      := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(GSK_ROOT)/syn/config.mk \
                 WORK_HOME=$(PNR_WORK) GSK_ROOT=$(GSK_ROOT) GSK_SYN_TOP=$(GSK_SYN_TOP) \
                 GSK_SYN_BUILD=$(GSK_SYN_BUILD) GSK_SYN_FLIST="$(GSK_SYN_FLIST)" \
                 GSK_SYN_SHELL=$(GSK_SYN_SHELL) NUM_CORES=$(PNR_CORES)

# TIMING
# An input-to-output path fails the timing run of gsk_top and is only listed for a unit,
# unless STA_PORT_PATHS=fail is given.
ifeq ($(GSK_SYN_TOP),gsk_top)
NETLISTS      := $(CORE_NETLIST) $(RESULTS)/1_2_yosys.v
FLOW_VARS     := SYNTH_CANONICALIZE_TCL=$(GSK_ROOT)/syn/core_blackbox.tcl
STA_PORT_PATHS ?= fail
else
NETLISTS      := $(RESULTS)/1_2_yosys.v
FLOW_VARS     :=
STA_PORT_PATHS ?= list
endif

.PHONY: synth netlist core sta pnr pnr-check

synth: $(if $(filter gsk_top,$(GSK_SYN_TOP)),core) netlist
	$(MAKE) sta

core:
	$(MAKE) netlist GSK_SYN_TOP=gsk_core WORK=$(CORE_WORK)

# Run time and peak memory go to synth_time.txt, which a netlist already up to date keeps.
netlist:
	mkdir -p $(WORK)
	$(FLOW) $(FLOW_VARS) -q $(RESULTS)/1_2_yosys.v || \
	  TMPDIR=/tmp /usr/bin/time -v -o $(WORK)/synth_time.txt \
	    $(FLOW) $(FLOW_VARS) $(RESULTS)/1_2_yosys.v

# A report without its input-to-output count did not finish, so it fails as well.
sta:
	set -o pipefail; \
	GSK_ROOT=$(GSK_ROOT) GSK_SYN_TOP=$(GSK_SYN_TOP) GSK_STA_LIBS="$(SLOW_LIBS)" \
	GSK_STA_NETLIST="$(NETLISTS)" GSK_STA_PORT_PATHS=$(STA_PORT_PATHS) \
	  /usr/bin/time -v -o $(WORK)/sta_time.txt \
	  sta -exit $(GSK_ROOT)/syn/sta.tcl | tee $(WORK)/sta_slow.rpt
	grep -q '^input to output paths ' $(WORK)/sta_slow.rpt

pnr:
	mkdir -p $(PNR_WORK)
	TMPDIR=/tmp $(PNR_FLOW) finish
	$(MAKE) pnr-check

pnr-check:
	python3 $(GSK_ROOT)/syn/pnr_check.py $(PNR_WORK) $(PNR_NAME)

export PLATFORM           = asap7
export DESIGN_NAME        = $(GSK_SYN_TOP)
export DESIGN_NICKNAME    = $(GSK_SYN_TOP)$(if $(filter 1,$(GSK_SYN_SHELL)),_own)_$(GSK_SYN_BUILD)

# SOURCES
# A unit run can name its own file lists here.
GSK_SYN_FLIST            ?= rtl/gsk.f
export VERILOG_FILES      = $(addprefix $(GSK_ROOT)/,$(shell cd $(GSK_ROOT) && \
                              cat $(GSK_SYN_FLIST) | grep -v '^\s*\(#\|$$\)' | awk '!seen[$$0]++'))
export VERILOG_DEFINES    = -DGSK_ASAP7_MACROS $(if $(filter small,$(GSK_SYN_BUILD)),-DGSK_BUILD_SMALL)
export SDC_FILE           = $(GSK_ROOT)/syn/gsk.sdc

# Unit tops default to the large configuration, so the small build overrides it.
export VERILOG_TOP_PARAMS = $(if $(filter small,$(GSK_SYN_BUILD)),Cfg gsk_pkg::GskCfgSmall)

# OWN LOGIC OF A MODULE LAID OUT BY PARTS
# Such a run cuts the parts out, as each has a run of its own, and lays out the rest.
# The scheduler's own logic is a few gates, so it joins that of gsk_top.
GSK_SHELL_PARTS_gsk_top   = gsk_host gsk_dma gsk_cand_buf gsk_err_ctrl gsk_planner \
                            gsk_rate_recovery gsk_sched_dispatch gsk_sched_cands \
                            gsk_sched_jobs gsk_enc gsk_core
GSK_SHELL_OPEN_gsk_top    = gsk_sched
GSK_SHELL_PARTS_gsk_enc   = gsk_enc_front gsk_enc_rm
GSK_SHELL_PARTS_gsk_core  = gsk_sequencer gsk_psum gsk_node_unit gsk_path_ctrl gsk_step_engine
ifeq ($(GSK_SYN_SHELL),1)
export GSK_SHELL_PARTS    = $(GSK_SHELL_PARTS_$(GSK_SYN_TOP))
export GSK_SHELL_OPEN     = $(GSK_SHELL_OPEN_$(GSK_SYN_TOP))
export SYNTH_CANONICALIZE_TCL = $(GSK_ROOT)/syn/shell.tcl
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     =

# CORNERS
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS    = $(wildcard $(PLATFORM_DIR)/lef/fake*.lef)
export ADDITIONAL_LIBS    = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fake*.lib)
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# FLOORPLAN
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.55

# Rate recovery's reorder and gather multiplexers left 2,763 violations in
# detailed routing at the common density, so its cells are spread wider.
# The scheduler's dispatch and candidate parts and the candidate buffer were
# left with hundreds to thousands of violations in their first detailed-routing
# passes at the common density, so their second runs spread them the same way.
# The step engine's read multiplexers left 5,152 violations after the first
# detailed-routing pass at the common density, and the host 1,983 at 30 % of
# it, so both are spread the same way. The encoder front still had 2,492 violations at 30 %
# of its first detailed-routing pass at the common density, and is spread as well.
PNR_SPREAD := gsk_rate_recovery gsk_sched_dispatch gsk_sched_cands gsk_cand_buf \
              gsk_step_engine gsk_host gsk_enc_front
ifneq ($(filter $(GSK_SYN_TOP),$(PNR_SPREAD)),)
export CORE_UTILIZATION   = 30
export PLACE_DENSITY      = 0.45
endif

# MACRO ROWS
# The macros of these runs are placed by script, so that their pins face open channels of
# GSK_MACRO_CHANNEL um, and no pins are placed on the left edge behind them. The core's own
# logic holds 31 register files and about 3,200 ports, so its core is larger and its pins
# take every edge. Detailed routing needs about 0.3 GB for each 1,000 um2 of a sparse core,
# so these cores are kept no larger than the macros and pins need. The candidate buffer's
# three macros are 166.6 um tall, which sets its core.
GSK_MACRO_ROWS := gsk_cand_buf_large gsk_enc_own_large gsk_core_own_large
ifneq ($(filter $(DESIGN_NICKNAME),$(GSK_MACRO_ROWS)),)
export MACRO_PLACEMENT_TCL = $(GSK_ROOT)/syn/macro_place.tcl
export GSK_MACRO_CHANNEL  = 12
export PLACE_PINS_ARGS    = $(if $(filter gsk_core,$(GSK_SYN_TOP)),,-exclude left:*)
endif
ifeq ($(DESIGN_NICKNAME),gsk_cand_buf_large)
export GSK_MACRO_CHANNEL  = 15
export CORE_UTILIZATION   =
export DIE_AREA           = 0 0 120 176
export CORE_AREA          = 1.08 1.08 118.92 174.96
endif
ifeq ($(DESIGN_NICKNAME),gsk_core_own_large)
export CORE_UTILIZATION   = 22
export GSK_MACRO_MARGIN   = 12
export PRE_CTS_TCL        = $(GSK_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GSK_ROOT)/syn/hold_buffers.tcl
endif

# LAYOUT
export POST_FINAL_REPORT_TCL = $(GSK_ROOT)/syn/pnr_report.tcl
# Hold is repaired on estimated wires, so it keeps a margin for the routed ones.
export HOLD_SLACK_MARGIN  = 25

# Units past 40,000 cells are laid out at the reduced configuration.
ifeq ($(GSK_SYN_BUILD),reduced)
export VERILOG_TOP_PARAMS = Cfg gsk_pkg::GskCfgReduced
endif

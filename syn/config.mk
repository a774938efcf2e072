# ============================================================================
# config.mk
# Layout settings of every place and route run
# ============================================================================

# PNR_RUN names the run. The runs share this file and syn/ttc_top.sdc, and
# differ only in the top, the size and the floorplan below.
PNR_RUN     ?= spipe
PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = asap7
export DESIGN_NICKNAME = $(PNR_RUN)
export SDC_FILE        = $(PROJECT_DIR)/syn/ttc_top.sdc

RTL_FILES  := $(shell grep -E '^rtl/.*\.sv$$' $(PROJECT_DIR)/rtl/ttc_full.f)
SIMT_FILES := $(shell grep -E '^rtl/.*\.sv$$' $(PROJECT_DIR)/rtl/ttc_simt_full.f)
LSU_FILES  := $(shell grep -E '^rtl/.*\.sv$$' $(PROJECT_DIR)/rtl/ttc_lsu_full.f)
RT_FILES   := $(shell grep -hE '^rtl/.*\.sv$$' $(PROJECT_DIR)/rtl/ttc_fp_ext.f $(PROJECT_DIR)/rtl/ttc_rt_full.f)

export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(RTL_FILES))

# The operand collector's RAM macro, unless a run names others
MACRO_NAME = fakeram7_256x32

# ============================================================================
# Corners
# ============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Runs
# ============================================================================

# Scalar pipeline, one of the two, at full width
ifeq ($(PNR_RUN),spipe)
export DESIGN_NAME      = ttc_spipe
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

# Bank arbiter at full size, its subarray commands timed to the ports. Its
# 10,558 pins set the die.
ifeq ($(PNR_RUN),arb)
export DESIGN_NAME      = ttc_bank_arb
export VERILOG_DEFINES  =
export DIE_AREA         = 0 0 150 150
export CORE_AREA        = 5 5 145 145
endif

# Arbiter, register file and crossbar with the ASAP7 macros, small size
ifeq ($(PNR_RUN),arb_vrf)
export DESIGN_NAME      = ttc_arb_vrf
export VERILOG_FILES   += $(PROJECT_DIR)/syn/ttc_arb_vrf.sv
export VERILOG_DEFINES  = -D TTC_CFG_SMALL -D TTC_ASAP7_MACROS
export DIE_AREA         = 0 0 260 260
export CORE_AREA        = 10 10 250 250
export MACRO_USE        = 1
endif

# Instruction buffer and warp scheduler at full size
ifeq ($(PNR_RUN),ibuf)
export DESIGN_NAME      = ttc_ibuf
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),warp_sched)
export DESIGN_NAME      = ttc_warp_sched
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

# The scoreboard holds a quarter of the full design, so it runs small
ifeq ($(PNR_RUN),scoreboard)
export DESIGN_NAME      = ttc_scoreboard
export VERILOG_DEFINES  = -D TTC_CFG_SMALL
export CORE_UTILIZATION = 50
endif

# Collectors at small size. Their 14,000 pins take two layers on each edge,
# because a die wide enough for one layer grows a clock tree whose skew the
# hold repair cannot make up.
ifeq ($(PNR_RUN),collect)
export DESIGN_NAME      = ttc_collect
export VERILOG_DEFINES  = -D TTC_CFG_SMALL
export DIE_AREA         = 0 0 130 130
export CORE_AREA        = 5 5 125 125
export IO_PLACER_H      = M4 M6
export IO_PLACER_V      = M5 M7
endif

ifeq ($(PNR_RUN),wb)
export DESIGN_NAME      = ttc_wb
export VERILOG_DEFINES  = -D TTC_CFG_SMALL
export DIE_AREA         = 0 0 110 110
export CORE_AREA        = 5 5 105 105
endif

# Registers, counters and the reset synchronizer at full size
ifeq ($(PNR_RUN),csr)
export DESIGN_NAME      = ttc_csr
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),counters)
export DESIGN_NAME      = ttc_counters
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),rst_sync)
export DESIGN_NAME      = ttc_rst_sync
export VERILOG_DEFINES  =
export DIE_AREA         = 0 0 12 12
export CORE_AREA        = 2 2 10 10
endif

# Whole block at small size, for the paths between units
ifeq ($(PNR_RUN),top_small)
export DESIGN_NAME      = ttc_top
export VERILOG_DEFINES  = -D TTC_CFG_SMALL -D TTC_ASAP7_MACROS
export CORE_UTILIZATION = 40
export MACRO_USE        = 1
endif

# ============================================================================
# SIMT unit runs
# ============================================================================

# The full unit is past 40,000 cells, so it is laid out whole at the small
# size and unit by unit at full size.
ifeq ($(PNR_RUN),simt_small)
export DESIGN_NAME      = ttc_simt_top
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(SIMT_FILES))
export VERILOG_DEFINES  = -D TTC_SIMT_CFG_SMALL -D TTC_ASAP7_MACROS
export CORE_UTILIZATION = 40
export MACRO_USE        = 1
MACRO_NAME              = fakeregfile_32x46
endif

ifeq ($(PNR_RUN),simt_update)
export DESIGN_NAME      = ttc_simt_update
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(SIMT_FILES))
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),simt_min_tree)
export DESIGN_NAME      = ttc_simt_min_tree
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(SIMT_FILES))
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),simt_select)
export DESIGN_NAME      = ttc_simt_select
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(SIMT_FILES))
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

# The intake's 2,348 port bits take about two hold buffers each, which at
# 50 % utilization filled the rows before the hold repair was done
ifeq ($(PNR_RUN),simt_intake)
export DESIGN_NAME      = ttc_simt_intake
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(SIMT_FILES))
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 30
endif

ifeq ($(PNR_RUN),simt_csr)
export DESIGN_NAME      = ttc_simt_csr
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(SIMT_FILES))
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),simt_resp)
export DESIGN_NAME      = ttc_simt_resp
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(SIMT_FILES))
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

# ============================================================================
# Load-store unit runs
# ============================================================================

LSU_SOURCES := $(addprefix $(PROJECT_DIR)/,$(LSU_FILES))

# Shared memory at full size, one macro per bank. The banks are placed by
# lsu_smem_macros.tcl in two bands with channels between the macros.
ifeq ($(PNR_RUN),lsu_smem)
export DESIGN_NAME         = ttc_lsu_smem
export VERILOG_FILES       = $(LSU_SOURCES)
export VERILOG_DEFINES     = -D TTC_ASAP7_MACROS
export DIE_AREA            = 0 0 310 270
export CORE_AREA           = 5 5 305 265
export MACRO_USE           = 1
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/lsu_smem_macros.tcl
endif

# Intake and writeback at full size. Their 6,018 and 3,252 pins set the die.
ifeq ($(PNR_RUN),lsu_intake)
export DESIGN_NAME      = ttc_lsu_intake
export VERILOG_FILES    = $(LSU_SOURCES)
export VERILOG_DEFINES  =
export DIE_AREA         = 0 0 90 90
export CORE_AREA        = 5 5 85 85
endif

ifeq ($(PNR_RUN),lsu_wb)
export DESIGN_NAME      = ttc_lsu_wb
export VERILOG_FILES    = $(LSU_SOURCES)
export VERILOG_DEFINES  =
export DIE_AREA         = 0 0 50 50
export CORE_AREA        = 5 5 45 45
endif

# Registers and counters at full size
ifeq ($(PNR_RUN),lsu_csr)
export DESIGN_NAME      = ttc_lsu_csr
export VERILOG_FILES    = $(LSU_SOURCES)
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

# Global path at full size, one unit per run
ifeq ($(PNR_RUN),lsu_coalesce)
export DESIGN_NAME      = ttc_lsu_coalesce
export VERILOG_FILES    = $(LSU_SOURCES)
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

# Pins are kept two tracks apart. With a pin on every track the router left
# V3 and V4 cut spacing violations between the vias of neighbouring pins on
# the right edge, with a 54.2 um die and with a 60 um one.
ifeq ($(PNR_RUN),lsu_track)
export DESIGN_NAME      = ttc_lsu_track
export VERILOG_FILES    = $(LSU_SOURCES)
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
PIN_SPACING             = 2
endif

ifeq ($(PNR_RUN),lsu_axi)
export DESIGN_NAME      = ttc_lsu_axi
export VERILOG_FILES    = $(LSU_SOURCES)
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),lsu_gather)
export DESIGN_NAME      = ttc_lsu_gather
export VERILOG_FILES    = $(LSU_SOURCES)
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

# Shared memory at the small size with its 8 bank macros, placed in two
# bands as in lsu_smem
ifeq ($(PNR_RUN),lsu_smem_small)
export DESIGN_NAME         = ttc_lsu_smem
export VERILOG_FILES       = $(LSU_SOURCES)
export VERILOG_DEFINES     = -D TTC_LSU_CFG_SMALL -D TTC_ASAP7_MACROS
export DIE_AREA            = 0 0 130 150
export CORE_AREA           = 5 5 125 145
export MACRO_USE           = 1
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/lsu_smem_macros.tcl
endif

# Whole block at the small size, for the paths between units. Its 8 bank
# macros are placed in two bands as in lsu_smem.
ifeq ($(PNR_RUN),lsu_small)
export DESIGN_NAME         = ttc_lsu_top
export VERILOG_FILES       = $(LSU_SOURCES)
export VERILOG_DEFINES     = -D TTC_LSU_CFG_SMALL -D TTC_ASAP7_MACROS
export DIE_AREA            = 0 0 180 180
export CORE_AREA           = 5 5 175 175
export MACRO_USE           = 1
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/lsu_smem_macros.tcl
endif

# ============================================================================
# Traversal unit runs
# ============================================================================

RT_SOURCES := $(addprefix $(PROJECT_DIR)/,$(RT_FILES))

# The reciprocal's seed table in the ray setup is a constant table of 7,424
# bits. It becomes logic, not a RAM, so the runs that hold the setup raise the
# memory limit above it. Every RAM still goes through the macro wrappers.
RT_TABLE_BITS := 8192

# The whole unit is past 40,000 cells at full size, so it is laid out whole at
# the small size and unit by unit at full size. The 1r1w buffers map to the
# register file macros and the stack to the single-port macros.
ifeq ($(PNR_RUN),rt_small)
export DESIGN_NAME           = ttc_rt_top
export VERILOG_FILES         = $(RT_SOURCES)
export VERILOG_DEFINES       = -D TTC_RT_CFG_SMALL -D TTC_ASAP7_MACROS
export CORE_UTILIZATION      = 40
export MACRO_USE             = 1
export SYNTH_MEMORY_MAX_BITS = $(RT_TABLE_BITS)
MACRO_NAME                   = fakeregfile_32x46 fakeram7_256x32
endif

# Box and triangle pipelines at full size. The triangle pipeline keeps its
# translate, shear and edge rows in register file macros.
ifeq ($(PNR_RUN),rt_box)
export DESIGN_NAME      = ttc_rt_box
export VERILOG_FILES    = $(RT_SOURCES)
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),rt_tri)
export DESIGN_NAME      = ttc_rt_tri
export VERILOG_FILES    = $(RT_SOURCES)
export VERILOG_DEFINES  = -D TTC_ASAP7_MACROS
export CORE_UTILIZATION = 40
export MACRO_USE        = 1
MACRO_NAME              = fakeregfile_32x46
endif

# Traversal step with its stack macros at full size
ifeq ($(PNR_RUN),rt_trav)
export DESIGN_NAME      = ttc_rt_trav
export VERILOG_FILES    = $(RT_SOURCES)
export VERILOG_DEFINES  = -D TTC_ASAP7_MACROS
export CORE_UTILIZATION = 40
export MACRO_USE        = 1
endif

# Intake with the ray setup and its ray buffer macros
ifeq ($(PNR_RUN),rt_intake)
export DESIGN_NAME           = ttc_rt_intake
export VERILOG_FILES         = $(RT_SOURCES)
export VERILOG_DEFINES       = -D TTC_ASAP7_MACROS
export CORE_UTILIZATION      = 40
export MACRO_USE             = 1
export SYNTH_MEMORY_MAX_BITS = $(RT_TABLE_BITS)
MACRO_NAME                   = fakeregfile_32x46
endif

ifeq ($(PNR_RUN),rt_fetch)
export DESIGN_NAME      = ttc_rt_fetch
export VERILOG_FILES    = $(RT_SOURCES)
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),rt_resp)
export DESIGN_NAME      = ttc_rt_resp
export VERILOG_FILES    = $(RT_SOURCES)
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

ifeq ($(PNR_RUN),rt_csr)
export DESIGN_NAME      = ttc_rt_csr
export VERILOG_FILES    = $(RT_SOURCES)
export VERILOG_DEFINES  =
export CORE_UTILIZATION = 50
endif

# ============================================================================
# Macros
# ============================================================================

ifeq ($(MACRO_USE),1)
export ADDITIONAL_LEFS  = $(foreach name,$(MACRO_NAME),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS  = $(foreach name,$(MACRO_NAME),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
endif

ifndef DESIGN_NAME
$(error PNR_RUN $(PNR_RUN) is not a run of this file)
endif

# The units have wide ports, so pins take every track of the edge layers
# unless a run sets a wider spacing
PIN_SPACING                  ?= 1
export PLACE_PINS_ARGS        = -min_distance $(PIN_SPACING) -min_distance_in_tracks
export PLACE_DENSITY_LB_ADDON = 0.10
export POST_FINAL_REPORT_TCL  = $(PROJECT_DIR)/syn/signoff_report.tcl

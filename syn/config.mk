# one config for every block; UNIT names the folder under rtl/ whose files.f is synthesized
ALR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= top

export PLATFORM = asap7
export DESIGN_NAME = alr_$(UNIT)
export DESIGN_NICKNAME = alr_$(UNIT)$(SIZE_TAG)
# a part of a unit (cd_engine for alr_cd_engine) is read with the file list of its unit
ALR_FOLDER := $(firstword $(subst _, ,$(UNIT)))
FILE_LIST = $(ALR_ROOT)/rtl/$(ALR_FOLDER)/files.f
ifneq ($(filter cabac_hpc%,$(UNIT)),)
FILE_LIST = $(ALR_ROOT)/rtl/cabac/hpc.f
endif

# A part has the wide ports of an internal interface on a small die, so its pins may use two
# layers in each direction and every track.
ifneq ($(ALR_FOLDER),$(UNIT))
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
export VERILOG_FILES = $(addprefix $(ALR_ROOT)/,$(shell grep -v '^\s*\(#\|$$\)' $(FILE_LIST)))
export VERILOG_DEFINES = -D SYNTHESIS -D ALR_ASAP7
ifeq ($(UNIT),top)
export VERILOG_TOP_PARAMS ?= MAX_WIDTH 7680 READ_OUTSTANDING 8
endif
export VERILOG_TOP_PARAMS ?=
export SDC_FILE = $(ALR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(foreach ram,$(ALR_RAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(ALR_RAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Rows stop 3 um from a macro, 1 um past the halo of the macro power grid. With the platform's
# 2 um the grid leaves a strip of rows above the chroma macros of alr_nbr that it cannot reach.
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export SKIP_LAST_GASP ?= 1

ALR_RAMS = fakeram_256x128 fakeram_256x64 fakeram7_256x32

# layout settings, used by make pnr
export POST_FINAL_REPORT_TCL = $(ALR_ROOT)/syn/pnr_report.tcl

# The fakeram write data pins have a 50 ps hold time at both corners, on top of the 40 ps clock
# uncertainty, so every data bit of a macro needs several hold buffers at the fast corner. In
# alr_nbr that is more than the flow's limit of 20% of the instances.
export ALR_HOLD_BUFFER_PERCENT = 60
export PRE_CTS_TCL = $(ALR_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ALR_ROOT)/syn/pnr_hold.tcl

# Hold is repaired on estimated wires and checked on the routed ones, which can take a few ps.
# alr_cabac_hpc_range ended at -1.5 ps on five input paths at BC with no margin, so hold repair
# leaves 10 ps to spare.
export HOLD_SLACK_MARGIN = 10

# alr_nbr missed hold at BC by 12.8 ps on macro pins after routing with the 10 ps margin, and
# alr_fetch at MAX_WIDTH 1920 by up to 27.6 ps. In alr_nbr the routed clock reached the macros
# 8.8 ps later and the data 7.4 ps sooner than estimated, so these blocks are repaired with 30 ps
# to spare, and their extra hold buffers need a higher limit.
ifneq ($(filter nbr fetch,$(UNIT)),)
export HOLD_SLACK_MARGIN = 30
export ALR_HOLD_BUFFER_PERCENT = 100
endif

# The bin window of alr_cabac_hpc ended 3.1 ps short at WC on one output after repair, so its
# setup repair aims 20 ps above zero and keeps the last-gasp pass.
ifeq ($(UNIT),cabac_hpc_window)
export SETUP_SLACK_MARGIN = 20
export SKIP_LAST_GASP = 0
endif

ifdef LAYOUT
ifeq ($(UNIT),fetch)
# the row buffer at MAX_WIDTH 7680 is 92 macros, too large for one layout
export VERILOG_TOP_PARAMS = MAX_WIDTH 1920
SIZE_TAG = _1920

# The 24 macros get a wider halo and the core more room, because a repair buffer on a macro net
# found no free site near the macro pins (DPL-0036).
export MACRO_PLACE_HALO = 5 5
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 6
export CORE_UTILIZATION = 35
endif
ifeq ($(UNIT),cabac_hpc_ctx)
# the context store at its 460 contexts is 80,048 cells, above the memory of one layout here
export VERILOG_TOP_PARAMS = CONTEXTS 128
SIZE_TAG = _128
endif
endif

GFH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GFH_UNIT ?= gfh_top

# DESIGN
# A run of a unit with the parameters of its other instance, and the top level with every unit left
# as a black box, take the module under another name.
GFH_MODULE = $(patsubst %_dl,%,$(patsubst %_ul,%,$(patsubst %_glue,%,$(GFH_UNIT))))
export PLATFORM = asap7
export DESIGN_NAME = $(GFH_MODULE)
export DESIGN_NICKNAME = $(GFH_UNIT)

GFH_LISTS := $(addprefix $(GFH_ROOT)/rtl/,$(filter-out -F,$(shell cat $(GFH_ROOT)/rtl/gfh.f)))
export VERILOG_FILES = $(foreach list,$(GFH_LISTS),$(addprefix $(dir $(list)),$(shell cat $(list))))
export VERILOG_DEFINES = -DGFH_ASAP7_MACROS
export SDC_FILE = $(GFH_ROOT)/syn/constraint.sdc

# PARAMETERS OF THE TOP-LEVEL INSTANCES
ifeq ($(GFH_UNIT),gfh_sect_table)
export VERILOG_TOP_PARAMS = UL 1
endif
ifeq ($(GFH_UNIT),gfh_sect_table_dl)
export VERILOG_TOP_PARAMS = UL 0
endif
ifeq ($(GFH_UNIT),gfh_weight_store)
export VERILOG_TOP_PARAMS = BOUNDARY_LAT gfh_pkg::PLAYOUT_BOUNDARY_LAT
endif
ifeq ($(GFH_UNIT),gfh_weight_store_ul)
export VERILOG_TOP_PARAMS = BOUNDARY_LAT gfh_pkg::CAPTURE_BOUNDARY_LAT
endif

# TOP-LEVEL GLUE
GFH_TOP_UNITS = gfh_time_base gfh_csr gfh_ingress gfh_bfp_decomp gfh_sect_table gfh_dl_jb \
	gfh_weight_store gfh_dl_beamformer gfh_ul_combiner gfh_playout gfh_ul_capture gfh_tx_sched \
	gfh_egress
ifeq ($(GFH_UNIT),gfh_top_glue)
export SYNTH_BLACKBOXES = $(GFH_TOP_UNITS)
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# RAM MACROS
GFH_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(GFH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GFH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# LAYOUT
# Every unit is laid out with the same settings. Units past 40,000 cells are laid out with the
# reduced sizes of the package, and only in layout runs.
GFH_REDUCED_UNITS ?= gfh_csr gfh_sect_table gfh_sect_table_dl gfh_dl_jb gfh_weight_store \
	gfh_weight_store_ul gfh_dl_beamformer gfh_ul_combiner gfh_ul_capture
ifeq ($(GFH_LAYOUT),1)
ifneq ($(filter $(GFH_UNIT),$(GFH_REDUCED_UNITS)),)
export VERILOG_DEFINES += -DGFH_LAYOUT_REDUCED
endif
endif
export CORE_UTILIZATION = 40
export PLACE_DENSITY_LB_ADDON = 0.20
export TNS_END_PERCENT = 100

# Repair overshoots by 10 ps because nothing repairs timing after detailed routing, whose parasitics
# differ a little from the global-route estimate.
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 10

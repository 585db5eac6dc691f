GFH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GFH_UNIT ?= gfh_top

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = $(GFH_UNIT)
export DESIGN_NICKNAME = $(GFH_UNIT)

GFH_LISTS := $(addprefix $(GFH_ROOT)/rtl/,$(filter-out -F,$(shell cat $(GFH_ROOT)/rtl/gfh.f)))
export VERILOG_FILES = $(foreach list,$(GFH_LISTS),$(addprefix $(dir $(list)),$(shell cat $(list))))
export VERILOG_DEFINES = -DGFH_ASAP7_MACROS
export SDC_FILE = $(GFH_ROOT)/syn/constraint.sdc

# The uplink section table is the larger of the two, because it adds the section lists.
ifeq ($(GFH_UNIT),gfh_sect_table)
export VERILOG_TOP_PARAMS = UL 1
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

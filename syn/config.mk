GFH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GFH_UNIT ?= gfh_top

# DESIGN
# A run of a unit with the parameters of its other instance, and a run of the top level or a unit
# with its parts left as black boxes, take the module under another name.
gfh_module = $(patsubst %_dl,%,$(patsubst %_ul,%,$(patsubst %_glue,%,$(1))))
GFH_MODULE = $(call gfh_module,$(GFH_UNIT))
export PLATFORM = asap7
export DESIGN_NAME = $(GFH_MODULE)
export DESIGN_NICKNAME = $(GFH_UNIT)

GFH_LISTS := $(addprefix $(GFH_ROOT)/rtl/,$(filter-out -F,$(shell cat $(GFH_ROOT)/rtl/gfh.f)))
export VERILOG_FILES = $(foreach list,$(GFH_LISTS),$(addprefix $(dir $(list)),$(shell cat $(list))))
export VERILOG_DEFINES = -DGFH_ASAP7_MACROS
export SDC_FILE = $(GFH_ROOT)/syn/constraint.sdc

# PARAMETERS OF THE TOP-LEVEL INSTANCES
ifneq ($(filter $(GFH_UNIT),gfh_sect_table gfh_sect_table_glue gfh_sect_lane_ul),)
export VERILOG_TOP_PARAMS = UL 1
endif
ifneq ($(filter $(GFH_UNIT),gfh_sect_table_dl gfh_sect_table_dl_glue gfh_sect_lane_dl),)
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
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(patsubst %_WC.lib,%_BC.lib,$(ADDITIONAL_LIBS))

# LAYOUT
# Every run is laid out with the same settings, except where a block below names a kind of run or
# a unit. A unit past 40,000 cells is laid out at the reduced sizes of the package, and only in
# layout runs, or in parts at full size: each part on its own, and the rest of the unit (its glue
# run) with the parts as black boxes, which take the abstract views that the part runs write.
GFH_REDUCED_UNITS ?= gfh_csr gfh_dl_jb gfh_weight_store gfh_weight_store_ul
ifeq ($(GFH_LAYOUT),1)
ifneq ($(filter $(GFH_UNIT),$(GFH_REDUCED_UNITS)),)
export VERILOG_DEFINES += -DGFH_LAYOUT_REDUCED
endif
endif

# PARTS OF THE GLUE RUNS
GFH_PARTS_gfh_dl_beamformer_glue = gfh_bf_chain
GFH_PARTS_gfh_ul_combiner_glue = gfh_comb_chain
GFH_PARTS_gfh_sect_table_glue = gfh_sect_lane_ul
GFH_PARTS_gfh_sect_table_dl_glue = gfh_sect_lane_dl
GFH_PARTS_gfh_ul_capture_glue = gfh_bfp_comp
GFH_PARTS = $(GFH_PARTS_$(GFH_UNIT))
GFH_PART_RUNS = $(sort $(foreach glue,$(filter GFH_PARTS_%,$(.VARIABLES)),$($(glue))))
ifneq ($(GFH_PARTS),)
export SYNTH_BLACKBOXES = $(foreach part,$(GFH_PARTS),$(call gfh_module,$(part)))
endif

# The abstract views are taken only where the layout gives the folder of the part runs, so that a
# glue run can also be synthesized before its parts are laid out.
gfh_part_file = $(GFH_PART_HOME)/$(1)/results/$(PLATFORM)/$(1)/base/$(2)
ifneq ($(GFH_PART_HOME),)
export ADDITIONAL_LEFS += $(foreach part,$(GFH_PARTS),\
	$(call gfh_part_file,$(part),$(call gfh_module,$(part)).lef))
export ADDITIONAL_LIBS += $(foreach part,$(GFH_PARTS),\
	$(call gfh_part_file,$(part),$(call gfh_module,$(part))_WC.lib))
export ADDITIONAL_GDS += $(foreach part,$(GFH_PARTS),$(call gfh_part_file,$(part),6_final.gds))
endif

# POWER GRID
# Whole units take the platform grid, whose top layer M6 carries the supply pins. A part keeps
# that grid and routes no signal above M6, so its abstract view blocks M1 to M6 only. A glue run
# adds M7 stripes over the whole core and drops vias from them onto the M6 pins of the parts.
ifneq ($(filter $(GFH_UNIT),$(GFH_PART_RUNS)),)
export MAX_ROUTING_LAYER = M6
endif
ifneq ($(GFH_PARTS),)
export PDN_TCL = $(GFH_ROOT)/syn/pdn_glue.tcl
export GFH_PART_CELLS = $(SYNTH_BLACKBOXES)
endif

# MACRO HALO
# The macro placer sets RAM macros against the core edge, so they keep 6 um for the routes to the
# pins of that edge and for the hold buffers of its ports. The parts of a glue run keep 2 um, because
# their channels carry only the glue. The UL capture glue also holds RAM macros and keeps 6 um.
ifeq ($(GFH_PARTS),)
export MACRO_PLACE_HALO = 6 6
else ifeq ($(GFH_UNIT),gfh_ul_capture_glue)
export MACRO_PLACE_HALO = 6 6
else
export MACRO_PLACE_HALO = 2 2
endif

# CELL ROWS
# The rows of these units keep the macro halo of the unit. With the platform's 2 um, two macro
# columns of the UL lane set halo to halo leave a column of rows 1.9 um wide between them, and a RAM
# macro of the egress set against a core edge a strip of rows 4 um wide, that no VSS stripe reaches.
GFH_ROW_HALO_UNITS = gfh_sect_lane_ul gfh_egress
ifneq ($(filter $(GFH_UNIT),$(GFH_ROW_HALO_UNITS)),)
export MACRO_ROWS_HALO_X = $(word 1,$(MACRO_PLACE_HALO))
export MACRO_ROWS_HALO_Y = $(word 2,$(MACRO_PLACE_HALO))
endif

# PLACEMENT OF GLUE RUNS
# Repair can put a buffer of a long net over a part, more than 25 um from the nearest free row, which is
# past the default reach of detailed placement (500 sites, 100 rows), so glue runs allow twice that.
ifneq ($(GFH_PARTS),)
export DETAIL_PLACEMENT_ARGS = -max_displacement {1000 200}
endif

# CLOCK TREE OF GLUE RUNS
# The few flops of a glue run sit in the channels between its parts. Small sink clusters give each
# group of flops a leaf buffer of its own, so that no leaf net spans the channels.
ifneq ($(GFH_PARTS),)
export CTS_CLUSTER_DIAMETER = 20
export CTS_CLUSTER_SIZE = 10
endif

# CLOCK TREE AND SLEW OF THE INGRESS
# The flow gives RAM macros a tree of their own from the clock root and clusters no macro clock pins
# when there are ten or fewer, which clocks a register-file macro of the ingress over a long net from
# near the root. Without insertion delays the macros join the register tree, and each takes a leaf
# buffer of the flops around it. The clusters are limited by size and diameter, because under the
# default limit on cluster capacitance a macro clock pin (25 fF) stays alone on a tree net of its
# own. Routing adds slew to long nets, so the ingress repairs slew with a 20 % margin.
ifeq ($(GFH_UNIT),gfh_ingress)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay \
	-sink_clustering_size 10 -sink_clustering_max_diameter 50
export SLEW_MARGIN = 20
endif

# SETTINGS
export CORE_UTILIZATION = 40

# The DL section lane holds 20 register-file macros, which with their 6 um halos take more than the
# whole core at 40 %, so the macro placer stops (MPL-0065). Its run takes a core at 20 %.
ifeq ($(GFH_UNIT),gfh_sect_lane_dl)
export CORE_UTILIZATION = 20
endif

# The UL lane has 34 such macros and would need a core of 52,000 um2 at 20 %, whose detailed routing
# would take more memory than the build machine keeps free.
# Its macros keep 3 um halos in a core at 30 % instead.
ifeq ($(GFH_UNIT),gfh_sect_lane_ul)
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 3 3
endif

# FLOORPLAN OF THE SECTION TABLES
# The glue of a section table is small beside its eight lanes. Sized by utilization, its core is
# about 800 um square, and the macro placer finds no balanced partitioning of the lanes in it
# (MPL-0045). The lanes are placed instead by lane_grid.tcl, in two rows of four that face one
# horizontal and two vertical channels, and the core is sized to that grid from the lane's abstract
# view, with bands above and below for the ports. The ports stay off the left and right edges,
# because a route from there would have to cross a lane, and the one layer over the lanes (M7) is
# vertical.
GFH_LANE_TABLES = gfh_sect_table_glue gfh_sect_table_dl_glue
ifneq ($(filter $(GFH_UNIT),$(GFH_LANE_TABLES)),)
ifneq ($(GFH_PART_HOME),)
export MACRO_PLACEMENT_TCL = $(GFH_ROOT)/syn/lane_grid.tcl
export GFH_LANE_CHANNEL = 40
export GFH_LANE_GAP = 40
GFH_LANE_BAND = 20
GFH_LANE_EDGE = 2
GFH_LANE_LEF = $(call gfh_part_file,$(GFH_PARTS),$(call gfh_module,$(GFH_PARTS)).lef)
GFH_LANE_AREA := $(shell awk -v channel=$(GFH_LANE_CHANNEL) -v gap=$(GFH_LANE_GAP) \
	-v band=$(GFH_LANE_BAND) -v edge=$(GFH_LANE_EDGE) '$$1 == "SIZE" { \
	x = 4 * $$2 + 2 * channel + gap + 2 * edge; y = 2 * $$4 + channel + 2 * band; \
	printf "%.3f %.3f %.3f %.3f", edge + x, edge + y, 2 * edge + x, 2 * edge + y; exit }' \
	$(GFH_LANE_LEF))
export CORE_UTILIZATION :=
export CORE_AREA = $(GFH_LANE_EDGE) $(GFH_LANE_EDGE) $(wordlist 1,2,$(GFH_LANE_AREA))
export DIE_AREA = 0 0 $(wordlist 3,4,$(GFH_LANE_AREA))
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
endif
endif

# FLOORPLAN OF THE BEAMFORMER AND COMBINER
# These glue runs hold about 130 cells beside four chains, as few as the section tables beside
# their lanes, so their chains are placed by chain_grid.tcl in two rows of two. The core is sized to
# that grid from the chain's abstract view, with a band on every side for the glue and the ports,
# because the chain run places its pins on any edge.
GFH_CHAIN_GLUES = gfh_dl_beamformer_glue gfh_ul_combiner_glue
ifneq ($(filter $(GFH_UNIT),$(GFH_CHAIN_GLUES)),)
ifneq ($(GFH_PART_HOME),)
export MACRO_PLACEMENT_TCL = $(GFH_ROOT)/syn/chain_grid.tcl
export GFH_CHAIN_CHANNEL = 20
GFH_CHAIN_BAND = 15
GFH_CHAIN_EDGE = 2
GFH_CHAIN_LEF = $(call gfh_part_file,$(GFH_PARTS),$(call gfh_module,$(GFH_PARTS)).lef)
GFH_CHAIN_AREA := $(shell awk -v channel=$(GFH_CHAIN_CHANNEL) -v band=$(GFH_CHAIN_BAND) \
	-v edge=$(GFH_CHAIN_EDGE) '$$1 == "SIZE" { \
	x = 2 * $$2 + channel + 2 * band; y = 2 * $$4 + channel + 2 * band; \
	printf "%.3f %.3f %.3f %.3f", edge + x, edge + y, 2 * edge + x, 2 * edge + y; exit }' \
	$(GFH_CHAIN_LEF))
export CORE_UTILIZATION :=
export CORE_AREA = $(GFH_CHAIN_EDGE) $(GFH_CHAIN_EDGE) $(wordlist 1,2,$(GFH_CHAIN_AREA))
export DIE_AREA = 0 0 $(wordlist 3,4,$(GFH_CHAIN_AREA))

# The operand nets run from the ports to all four chains across channels, and routing adds slew
# that the estimate their buffers are sized for misses, so slew is repaired with a 40 % margin.
export SLEW_MARGIN = 40
endif
endif

export PLACE_DENSITY_LB_ADDON = 0.20
export TNS_END_PERCENT = 100

# Repair overshoots because nothing repairs timing after detailed routing, whose parasitics differ
# from the global-route estimate. Hold keeps 25 ps in hand, because routing takes hold slack at RAM
# macros whose clock pins end long tree nets.
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 25

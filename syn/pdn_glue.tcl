source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# M7 STRIPES
# The core grid of the platform stops at M6, which the abstract views of the parts block.
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} \
  -offset {2.7}
add_pdn_connect -grid {top} -layers {M6 M7}

# PARTS
# The RAM macros keep the M4 to M5 grids of the platform.
define_pdn_grid -name {part_grid} -voltage_domains {CORE} -macro \
  -cells $::env(GFH_PART_CELLS) -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {part_grid} -layers {M6 M7}

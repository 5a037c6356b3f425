# Power grid of a block that a parent reads as a macro: the platform's block
# grid, with pins on M5 and nothing above, and the RAM macros connected from
# M4 to M5 as in the platform's default grid
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

define_pdn_grid -name {macro_r0} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_r0} -layers {M4 M5}
define_pdn_grid -name {macro_r90} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {macro_r90} -layers {M4 M5}

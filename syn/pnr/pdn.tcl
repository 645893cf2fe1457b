# Power grid: the platform's core grid, plus a grid over each SRAM macro

source $::env(PLATFORM_DIR)/pdn.tcl

# macro supplies
# The array supply is tied to the core supply because the design has one
# power domain.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

# macro grid
# The macros bring their supplies out as Metal4 straps. Metal5 stripes cross
# them and meet the TopMetal1 stripes of the core grid. The array straps of
# the 64-word macros are only 19 um long, so the pitch is kept below that.
# The halo is 1 um because the rows stop at least 2 um from a macro. With a
# 2 um halo the via pads of the first rail beside a macro reached into it,
# and that rail got no via up to the straps along the whole macro.
define_pdn_grid -macro -cells {RM_IHPSG13_.*} -name {sram} -voltage_domains {CORE} \
  -orient {R0 R180 MX MY} -halo {1.0 1.0 1.0 1.0} -grid_over_boundary
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {12.6} -offset {3.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}

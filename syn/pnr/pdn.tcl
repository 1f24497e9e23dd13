# Power grid with the SRAM macros

# The macro supply pins are named before the platform grid is read, because
# its global_connect applies every rule given so far.
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground

source $::env(PLATFORM_DIR)/pdn.tcl

# Macro grid

# The macro supply pins are Metal4 bars, and VDDARRAY! covers only the upper
# part of each macro (19 um on the 64 x 64 one). The Metal5 stripes are 12 um
# apart so that every bar meets a stripe of its own net.
define_pdn_grid -macro -default -name sram -voltage_domains {CORE}
add_pdn_stripe -grid sram -layer Metal5 -width 2.0 -pitch 12.0 -offset 4.0
add_pdn_connect -grid sram -layers {Metal4 Metal5}
add_pdn_connect -grid sram -layers {Metal5 TopMetal1}

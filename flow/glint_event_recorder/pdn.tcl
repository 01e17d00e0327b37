# Power grid of glint_event_recorder on sky130hd: the platform's grid (met1
# rails, met4 and met5 stripes) and the SRAM macros' own supply pins, which
# they name vdd and gnd: the platform's connections do not match them.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {VPWR}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {VPB}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^vdd$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {VGND}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {VNB}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^gnd$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# met1 rails, met4 and met5 stripes, as the platform's standard-cell grid.
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {met5}
add_pdn_stripe -grid {grid} -layer {met1} -width {0.48} -pitch {5.44} -offset {0} -followpins
add_pdn_stripe -grid {grid} -layer {met4} -width {1.600} -pitch {27.140} -offset {13.570}
add_pdn_stripe -grid {grid} -layer {met5} -width {1.600} -pitch {27.200} -offset {13.600}
add_pdn_connect -grid {grid} -layers {met1 met4}
add_pdn_connect -grid {grid} -layers {met4 met5}

# The macros have no grid of their own: the met5 stripes run over them (the
# macro uses met1 to met4 only) and the met4 stripes stop short of them. Their
# supply straps on met4 are too narrow for a via from met5, so sram_power.tcl,
# run after this grid, feeds each macro from its sides.

# Row cut and tap cells of glint_event_recorder: the platform's tap cells
# every 14 um, with the rows cut back from each macro by the keep-out of
# MACRO_PLACE_HALO (x y in um), not at the macro's edge. The keep-out holds
# the macro's supply stripes and met3 stubs beside its sides
# (sram_power.tcl) and the escapes of its signal pins on all four edges, so
# that no standard cell sits against a pin or an obstruction edge.
lassign $::env(MACRO_PLACE_HALO) er_halo_x er_halo_y
tapcell \
  -distance 14 \
  -tapcell_master $::env(TAP_CELL_NAME) \
  -halo_width_x $er_halo_x \
  -halo_width_y $er_halo_y

# Placement of the two SRAM macros of glint_event_recorder, run after the
# flow's macro placer: side by side in the upper part of the core, upright,
# with the standard cells in the strip below them.
# The rows reach to the macros' edges (the flow cuts them with no halo); the
# macros' supply stripes and stubs beside them (sram_power.tcl) are on met3
# and met4, above the cells.
# Places in um of each macro's lower left corner, on the grid the macro
# placer snaps them to; the flow's placer locks what it placed, and these
# places replace its own.
set er_places {
  {u_ram.g_macro.g_column\[0\].u_sram} 60.54 220.605
  {u_ram.g_macro.g_column\[1\].u_sram} 500.30 220.605
}
set er_dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach {er_name er_x er_y} $er_places {
  set er_inst [[ord::get_db_block] findInst $er_name]
  if {$er_inst eq "NULL"} {
    error "macro_place: no macro $er_name"
  }
  $er_inst setPlacementStatus PLACED
  $er_inst setOrient R0
  $er_inst setLocation [expr {round($er_x * $er_dbu)}] [expr {round($er_y * $er_dbu)}]
  $er_inst setPlacementStatus LOCKED
}

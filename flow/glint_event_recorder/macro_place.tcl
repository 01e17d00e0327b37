# Placement of the two SRAM macros of glint_event_recorder, run after the
# flow's macro placer: side by side in the upper part of the core, upright,
# with the standard cells in the strip below them.
# The flow's macro placer leaves a placement blockage (the macro and its
# halo) where it put each macro; moved with the macros, those would wall off
# the strip for the standard cells, so they are removed here. The rows are
# cut back from the macros' new places by the keep-out of tapcell.tcl.
# Places in um of each macro's lower left corner, on the grid the macro
# placer snaps them to (moved from its places by whole met4 pitches); the
# flow's placer locks what it placed, and these places replace its own. Both
# sides of each macro hold signal pins (the write port's address on the left,
# the read port's on the right), so the 227 um of the core's width beside the
# macros is shared about evenly: 74 um on the left, 77 um between them, 75 um
# on the right.
set er_places {
  {u_ram.g_macro.g_column\[0\].u_sram} 84.46 220.605
  {u_ram.g_macro.g_column\[1\].u_sram} 538.02 220.605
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

# The macro placer's blockages, at its own places of the macros.
set er_blockages [[ord::get_db_block] getBlockages]
foreach er_blockage $er_blockages {
  odb::dbBlockage_destroy $er_blockage
}
puts "macro_place: [llength $er_blockages] placement blockages of the macro placer removed"

# Routing obstructions over each macro. Its view leaves gaps between its
# supply straps on met4 and between the shapes of its met1 to met3
# obstructions, and the router threads signals through them, shorting them to
# the macro's supply lines inside. So the router keeps off the macro on met1
# to met4 (met5 is free: the macro does not use it), but for a margin along
# the edges that hold signal pins: the side edges on met3, the top and bottom
# edges on met4.
set er_tech [ord::get_db_tech]
set er_margin [expr {round(1.5 * $er_dbu)}]
set er_obstructions 0
foreach {er_name er_x er_y} $er_places {
  set er_bbox [[[ord::get_db_block] findInst $er_name] getBBox]
  set er_x1 [$er_bbox xMin]
  set er_y1 [$er_bbox yMin]
  set er_x2 [$er_bbox xMax]
  set er_y2 [$er_bbox yMax]
  foreach {er_layer er_box} [list \
    met1 [list $er_x1 $er_y1 $er_x2 $er_y2] \
    met2 [list $er_x1 $er_y1 $er_x2 $er_y2] \
    met3 [list [expr {$er_x1 + $er_margin}] $er_y1 [expr {$er_x2 - $er_margin}] $er_y2] \
    met4 [list $er_x1 [expr {$er_y1 + $er_margin}] $er_x2 [expr {$er_y2 - $er_margin}]]] {
    odb::dbObstruction_create [ord::get_db_block] [$er_tech findLayer $er_layer] {*}$er_box
    incr er_obstructions
  }
}
puts "macro_place: $er_obstructions routing obstructions over the macros"

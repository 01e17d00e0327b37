# Supply hookup of the SRAM macros, run after the power grid is built. The
# macro's supply straps on met4 are 0.37 um wide at a 1.36 um pitch, too
# narrow for a via to met5, so each macro is fed from its sides: beside each
# side edge one met4 stripe per supply, as tall as the macro, placed clear of
# the grid's own met4 stripes and joined by vias to the grid's met5 stripes
# of its net above; each of the macro's met3 supply lines that ends on that
# edge is extended by a met3 stub to its net's stripe and joined to it by a
# via. Lines near a signal pin on the edge are left alone, so that the pin's
# escape stays free.
set er_block [ord::get_db_block]
set er_tech [ord::get_db_tech]
set ::er_dbu [$er_tech getDbUnitsPerMicron]
set er_met3 [$er_tech findLayer met3]
set er_met4 [$er_tech findLayer met4]
set er_met5 [$er_tech findLayer met5]
set er_via34 [$er_tech findVia M3M4_PR]
set er_via45 [$er_tech findVia M4M5_PR]

proc er_um {value} {
  return [expr {round($value * $::er_dbu)}]
}

set ::er_stripe_w [er_um 1.6]
# The stripes' nearest edge to the macro, the farthest they may go, the step
# of the search, the space kept to other met4 shapes, the stripes' reach
# beyond the macro's top and bottom, and the clearance around a signal pin.
set ::er_near [er_um 2.0]
set ::er_far [er_um 18.0]
set ::er_step [er_um 0.46]
set ::er_space [er_um 1.0]
set er_reach [er_um 3.0]
set er_pin_clearance [er_um 1.5]
set er_edge_tolerance [er_um 0.1]
set er_supply_pin(VDD) vdd
set er_supply_pin(VSS) gnd

# The macro's pin shapes on one layer in design coordinates, {x1 y1 x2 y2},
# for the orientations that keep its sides vertical.
proc er_pin_boxes {inst mterm layer} {
  set bbox [$inst getBBox]
  set width [[$inst getMaster] getWidth]
  set height [[$inst getMaster] getHeight]
  set orient [$inst getOrient]
  if {$orient ni {R0 MX MY R180}} {
    error "sram_power: [$inst getName] is turned ($orient); its sides must be vertical"
  }
  set flip_x [expr {$orient in {MY R180}}]
  set flip_y [expr {$orient in {MX R180}}]
  set boxes {}
  foreach mpin [$mterm getMPins] {
    foreach box [$mpin getGeometry] {
      if {[$box getTechLayer] ne $layer} {
        continue
      }
      if {$flip_x} {
        set x1 [expr {[$bbox xMin] + $width - [$box xMax]}]
        set x2 [expr {[$bbox xMin] + $width - [$box xMin]}]
      } else {
        set x1 [expr {[$bbox xMin] + [$box xMin]}]
        set x2 [expr {[$bbox xMin] + [$box xMax]}]
      }
      if {$flip_y} {
        set y1 [expr {[$bbox yMin] + $height - [$box yMax]}]
        set y2 [expr {[$bbox yMin] + $height - [$box yMin]}]
      } else {
        set y1 [expr {[$bbox yMin] + [$box yMin]}]
        set y2 [expr {[$bbox yMin] + [$box yMax]}]
      }
      lappend boxes [list $x1 $y1 $x2 $y2]
    }
  }
  return $boxes
}

# Every special met4 shape of the design so far, {x1 y1 x2 y2}.
set ::er_met4_shapes {}
foreach er_net_name {VDD VSS} {
  set er_net($er_net_name) [$er_block findNet $er_net_name]
  if {$er_net($er_net_name) eq "NULL"} {
    error "sram_power: no supply net $er_net_name"
  }
  foreach er_swire [$er_net($er_net_name) getSWires] {
    foreach er_sbox [$er_swire getWires] {
      if {![$er_sbox isVia] && [$er_sbox getTechLayer] eq $er_met4} {
        lappend ::er_met4_shapes [list [$er_sbox xMin] [$er_sbox yMin] [$er_sbox xMax] [$er_sbox yMax]]
      }
    }
  }
}

proc er_met4_free {x1 y1 x2 y2} {
  set space $::er_space
  foreach shape $::er_met4_shapes {
    lassign $shape sx1 sy1 sx2 sy2
    if {$x1 - $space < $sx2 && $x2 + $space > $sx1 && $y1 - $space < $sy2 && $y2 + $space > $sy1} {
      return 0
    }
  }
  return 1
}

# The first free place for a stripe beside an edge, searching away from it.
proc er_place_stripe {side edge y1 y2} {
  for {set gap $::er_near} {$gap <= $::er_far} {incr gap $::er_step} {
    if {$side eq "left"} {
      set x2 [expr {$edge - $gap}]
      set x1 [expr {$x2 - $::er_stripe_w}]
    } else {
      set x1 [expr {$edge + $gap}]
      set x2 [expr {$x1 + $::er_stripe_w}]
    }
    if {[er_met4_free $x1 $y1 $x2 $y2]} {
      lappend ::er_met4_shapes [list $x1 $y1 $x2 $y2]
      return [list $x1 $x2]
    }
  }
  error "sram_power: no room for a supply stripe on the $side of a macro"
}

set er_macros 0
set er_stubs 0
set er_vias 0
foreach er_inst [$er_block getInsts] {
  set er_master [$er_inst getMaster]
  if {![$er_master isBlock]} {
    continue
  }
  incr er_macros
  set er_bbox [$er_inst getBBox]
  set er_edge(left) [$er_bbox xMin]
  set er_edge(right) [$er_bbox xMax]
  set er_y1 [expr {[$er_bbox yMin] - $er_reach}]
  set er_y2 [expr {[$er_bbox yMax] + $er_reach}]

  set er_signal_bands {}
  foreach er_mterm [$er_master getMTerms] {
    if {[$er_mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach er_box [er_pin_boxes $er_inst $er_mterm $er_met3] {
      lappend er_signal_bands [list [lindex $er_box 1] [lindex $er_box 3]]
    }
  }

  foreach er_net_name {VSS VDD} {
    set er_wire [odb::dbSWire_create $er_net($er_net_name) ROUTED]
    foreach er_side {left right} {
      set er_stripe($er_side) [er_place_stripe $er_side $er_edge($er_side) $er_y1 $er_y2]
      lassign $er_stripe($er_side) er_sx1 er_sx2
      odb::dbSBox_create $er_wire $er_met4 $er_sx1 $er_y1 $er_sx2 $er_y2 STRIPE
      # Vias to the grid's met5 stripes of this net that cross the stripe.
      set er_cx [expr {($er_sx1 + $er_sx2) / 2}]
      foreach er_swire [$er_net($er_net_name) getSWires] {
        if {$er_swire eq $er_wire} {
          continue
        }
        foreach er_sbox [$er_swire getWires] {
          if {[$er_sbox isVia] || [$er_sbox getTechLayer] ne $er_met5} {
            continue
          }
          set er_cy [expr {([$er_sbox yMin] + [$er_sbox yMax]) / 2}]
          if {[$er_sbox xMin] <= $er_sx1 && [$er_sbox xMax] >= $er_sx2 &&
              $er_cy - $::er_stripe_w / 2 >= $er_y1 && $er_cy + $::er_stripe_w / 2 <= $er_y2} {
            odb::dbSBox_create $er_wire $er_via45 $er_cx $er_cy STRIPE
            incr er_vias
          }
        }
      }
    }

    set er_mterm [$er_master findMTerm $er_supply_pin($er_net_name)]
    foreach er_box [er_pin_boxes $er_inst $er_mterm $er_met3] {
      lassign $er_box er_x1 er_py1 er_x2 er_py2
      if {$er_x1 - $er_edge(left) <= $er_edge_tolerance} {
        lassign $er_stripe(left) er_sx1 er_sx2
        set er_stub [list $er_sx1 $er_x2]
      } elseif {$er_edge(right) - $er_x2 <= $er_edge_tolerance} {
        lassign $er_stripe(right) er_sx1 er_sx2
        set er_stub [list $er_x1 $er_sx2]
      } else {
        continue
      }
      set er_clear 1
      foreach er_band $er_signal_bands {
        if {$er_py2 + $er_pin_clearance > [lindex $er_band 0] &&
            $er_py1 - $er_pin_clearance < [lindex $er_band 1]} {
          set er_clear 0
        }
      }
      if {!$er_clear} {
        continue
      }
      odb::dbSBox_create $er_wire $er_met3 [lindex $er_stub 0] $er_py1 [lindex $er_stub 1] $er_py2 STRIPE
      odb::dbSBox_create $er_wire $er_via34 [expr {($er_sx1 + $er_sx2) / 2}] \
        [expr {($er_py1 + $er_py2) / 2}] STRIPE
      incr er_stubs
    }
  }
}
puts "sram_power: $er_macros macros, $er_stubs met3 supply stubs, $er_vias vias to met5"
if {$er_macros > 0 && ($er_stubs == 0 || $er_vias == 0)} {
  error "sram_power: a macro's supply is not joined to the grid"
}

# Macro pins on the routing grid

# The RAM macros keep their M4 supply rails 24 nm inside the signal pins,
# closer than the wide-metal spacing. A via dropped onto a pin from an M5 or M3
# track that nearly lines up with it pokes a few nm past the pin toward the
# rails, and the router cannot mend that. We shift each macro by under 0.15 um
# so that the M5 track at the pin lies on its inner edge, which rules out every
# such via and leaves the router to enter the pins in plane from outside.
# Offsets are in database units (nm), mirrored for pins on the left edge.

proc gcd {a b} {
  while {$b != 0} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}

proc macro_track_grid {block layer_name} {
  foreach grid [$block getTrackGrids] {
    if {[[$grid getTechLayer] getName] eq $layer_name} {
      lassign [$grid getGridPatternX 0] origin count pitch
      return [list $origin $pitch]
    }
  }
  error "no $layer_name track grid"
}

# Side of the signal pins and the x of their inner edge
proc macro_pin_edge {inst} {
  set box [$inst getBBox]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      return [list left [$pin xMax]]
    }
    if {[$pin xMax] == [$box xMax]} {
      return [list right [$pin xMin]]
    }
  }
  return [list none 0]
}

proc macro_overlaps {block inst x_new} {
  set box [$inst getBBox]
  set x_end [expr {$x_new + [$box getDX]}]
  set core [$block getCoreArea]
  if {$x_new < [$core xMin] || $x_end > [$core xMax]} {
    return 1
  }
  foreach other [$block getInsts] {
    if {$other eq $inst || ![[$other getMaster] isBlock]} {
      continue
    }
    set other_box [$other getBBox]
    if {$x_new < [$other_box xMax] && $x_end > [$other_box xMin]
        && [$box yMin] < [$other_box yMax] && [$box yMax] > [$other_box yMin]} {
      return 1
    }
  }
  return 0
}

proc align_macro_pins {} {
  set block [ord::get_db_block]
  lassign [macro_track_grid $block M5] m5_origin m5_pitch
  lassign [macro_track_grid $block M3] m3_origin m3_pitch
  set period [expr {$m5_pitch * $m3_pitch / [gcd $m5_pitch $m3_pitch]}]

  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    lassign [macro_pin_edge $inst] side edge
    if {$side eq "none"} {
      continue
    }
    lassign [$inst getLocation] x y
    set box [$inst getBBox]

    # Track offsets from the inner pin edge
    if {$side eq "left"} {
      set m5_want -1
      set m3_want 8
    } else {
      set m5_want 1
      set m3_want -2
    }

    set delta ""
    for {set step 0} {$step < $period} {incr step} {
      set inner [expr {$edge + $step}]
      if {($inner + $m5_want - $m5_origin) % $m5_pitch == 0
          && ($inner + $m3_want - $m3_origin) % $m3_pitch == 0} {
        set delta $step
        break
      }
    }
    if {$delta eq ""} {
      error "no aligned place for [$inst getName]"
    }

    # Nearest of the two aligned places that stays clear
    set moves [lsort -command {apply {{a b} {expr {abs($a) - abs($b)}}}} \
      [list $delta [expr {$delta - $period}]]]
    set moved 0
    foreach move $moves {
      if {![macro_overlaps $block $inst [expr {[$box xMin] + $move}]]} {
        set status [$inst getPlacementStatus]
        $inst setPlacementStatus PLACED
        $inst setLocation [expr {$x + $move}] $y
        $inst setPlacementStatus $status
        puts "macro [$inst getName] pins $side, moved [expr {$move / double([$block getDbUnitsPerMicron])}] um"
        set moved 1
        break
      }
    }
    if {!$moved} {
      error "macro [$inst getName] has no aligned place"
    }
  }
}

align_macro_pins

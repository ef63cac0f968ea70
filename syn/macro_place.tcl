# MACRO ROWS
# Macros are placed in rows from the lower left corner of the core, each turned so that its
# pins face right into a channel of standard cells, and a row that is full continues above
# the last one. The automatic placer set macros back to back with their pins in 4 um
# channels, where detailed routing did not converge.
set channel $::env(GSK_MACRO_CHANNEL)
set row_gap 10.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set site [[lindex [$block getRows] 0] getSite]
set site_width [$site getWidth]
set row_height [$site getHeight]

# The pins lie on the M4 track grid when a macro's origin lies on a multiple of its pitch.
set pitch [[[ord::get_db_tech] findLayer M4] getPitch]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

# A core whose left edge holds pins keeps a channel behind the first column as well.
set margin [expr {[info exists ::env(GSK_MACRO_MARGIN)] ? $::env(GSK_MACRO_MARGIN) : 0.0}]
set left_edge [expr {[$core xMin] + max(2 * $row_height, round($margin * $dbu))}]
set x $left_edge
set y [expr {[$core yMin] + 2 * $row_height}]
set tallest 0
foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]

  # Pins on the left edge are mirrored to the right, and pins on neither side edge are refused.
  set left 0
  set right 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$mterm getBBox]
    if {[$box xMin] == 0} {
      incr left
    } elseif {[$box xMax] == $width} {
      incr right
    } else {
      error "macro_place: a pin of [$master getName] is on neither side edge"
    }
  }
  if {$left > 0 && $right > 0} {
    error "macro_place: [$master getName] has pins on both side edges"
  }
  set orient [expr {$left > 0 ? "MY" : "R0"}]

  if {$x + $width > [$core xMax] && $x > $left_edge} {
    set x $left_edge
    set y [expr {$y + $tallest + round($row_gap * $dbu)}]
    set tallest 0
  }
  set x [expr {$x - ($x - [$core xMin]) % $site_width}]
  set y [expr {($y + $pitch - 1) / $pitch * $pitch}]
  if {$x + $width > [$core xMax] || $y + $height > [$core yMax]} {
    error "macro_place: $name does not fit in the core"
  }
  place_macro -macro_name $name -location [list [expr {double($x) / $dbu}] \
    [expr {double($y) / $dbu}]] -orientation $orient
  set x [expr {$x + $width + round($channel * $dbu)}]
  set tallest [expr {max($tallest, $height)}]
}

# Register-file macros have all their signal pins along the west side (some
# 150 to 210 pins on M4), and the router could not reach them where the macro
# placer had put that side against the die edge. They are placed here instead,
# in bands along the south and north core edges, mirrored so that the pins
# face east into a channel that is kept free of cells. The macro placer then
# places any other macros around them, and the rows are cut back
# MACRO_ROWS_HALO_X from every macro, which clears the channel of cells.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# distances in microns: from the core edge, the least channel in front of the
# pins, and between stacked macros
set inset [expr {round(10.0 * $dbu)}]
set channel [expr {round($::env(MACRO_ROWS_HALO_X) * $dbu)}]
set gap [expr {round(2.0 * $dbu)}]

set regfiles {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [string match fakeregfile_* [$master getName]]} {
    lappend regfiles $inst
  }
}

if {[llength $regfiles] > 0} {
  set masters [lsort -unique [lmap inst $regfiles {[$inst getMaster] getName}]]
  if {[llength $masters] > 1} {
    error "place_regfiles: one register-file master a block, found $masters"
  }
  set master [[lindex $regfiles 0] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set count [llength $regfiles]

  # columns of stacked macros spread evenly along the south and north edges,
  # stacked higher until the channels in front of the pins are wide enough
  set span [expr {[$core dx] - 2 * $inset}]
  set bands [expr {$count > 1 ? 2 : 1}]
  set stack 1
  while 1 {
    set columns [expr {($count + $bands * $stack - 1) / ($bands * $stack)}]
    set pitch [expr {$span / $columns}]
    if {$pitch - $width >= $channel} {
      break
    }
    if {$columns == 1} {
      error "place_regfiles: core too narrow for a column of [$master getName]"
    }
    incr stack
  }
  set band_height [expr {$stack * $height + ($stack - 1) * $gap}]
  if {3 * $bands * ($band_height + $inset) > 2 * [$core dy]} {
    error "place_regfiles: $count macros of [$master getName] take more than two thirds of the core height"
  }
  puts "place_regfiles: $count macros of [$master getName] in $bands bands of $columns columns, $stack high"

  set start_x [expr {[$core xMin] + $inset + ($pitch - $width - $channel) / 2}]
  set index 0
  foreach inst $regfiles {
    set band [expr {$index / ($columns * $stack)}]
    set column [expr {($index / $stack) % $columns}]
    set level [expr {$index % $stack}]
    set x [expr {$start_x + $column * $pitch}]
    if {$band == 0} {
      set y [expr {[$core yMin] + $inset + $level * ($height + $gap)}]
    } else {
      set y [expr {[$core yMax] - $inset - $band_height + $level * ($height + $gap)}]
    }

    # mirrored about the y axis, so the pins of the west side face east
    place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] -orientation MY
    $inst setPlacementStatus LOCKED
    incr index
  }
}

# Register-file macros have all their signal pins along the west side (some
# 150 to 210 pins on M4), and the router could not reach them where the macro
# placer had put that side against the die edge. They are placed here instead,
# in bands along the south and north core edges, mirrored so that the pins
# face east into a channel that is kept free of cells. The macro placer then
# places any other macros around them.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# distances in microns: from the core edge, in front of the pins, between
# stacked macros, and round each macro for cells
set inset [expr {round(10.0 * $dbu)}]
set channel [expr {round(10.0 * $dbu)}]
set gap [expr {round(2.0 * $dbu)}]
set halo [expr {round(2.0 * $dbu)}]

set regfiles {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [string match fakeregfile_* [$master getName]]} {
    lappend regfiles $inst
  }
}

if {[llength $regfiles] > 0} {
  set masters [lsort -unique [lmap inst $regfiles {[[$inst getMaster] getName]}]]
  if {[llength $masters] > 1} {
    error "place_regfiles: one register-file master a block, found $masters"
  }
  set master [[lindex $regfiles 0] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set count [llength $regfiles]

  # columns of stacked macros, each column followed by its pin channel
  set pitch [expr {$width + $channel}]
  set span_x [expr {[$core dx] - 2 * $inset}]
  set columns_per_band [expr {$span_x / $pitch}]
  if {$columns_per_band < 1} {
    error "place_regfiles: core too narrow for one column of $master"
  }
  set columns [expr {($count + 1) / 2}]
  set bands 2
  if {$columns <= $columns_per_band} {
    set bands 1
    set columns $count
  }
  set stack 1
  while {$stack * $bands * $columns_per_band < $count} {
    incr stack
  }
  set columns [expr {($count + $stack * $bands - 1) / ($stack * $bands)}]
  set band_height [expr {$stack * $height + ($stack - 1) * $gap}]
  if {$bands * ($band_height + $inset) > [$core dy] / 2} {
    error "place_regfiles: $count macros of $master take more than half the core height"
  }
  puts "place_regfiles: $count macros of $master in $bands bands of $columns columns, $stack high"

  # each band is centred along its edge
  set band_width [expr {$columns * $pitch - $channel}]
  set start_x [expr {[$core xMin] + ([$core dx] - $band_width - $channel) / 2}]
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
    odb::dbBox_create $inst $halo $halo $halo $halo

    # no cells in front of the pins
    if {$level == 0} {
      set channel_x [expr {$x + $width}]
      odb::dbBlockage_create $block $channel_x $y [expr {$channel_x + $channel}] [expr {$y + $band_height}]
    }
    incr index
  }
}

# PLACEMENT GRID
# Register files have their origin on a 2.16 um grid in y, so their M4 pins sit
# on the M4 tracks and the rows line up beside them. Flipping in y (MX) would
# put the pins half a track off, so columns are mirrored in x only (MY).
# In x a pin lies halfway between two M5 tracks. A via on an M5 track over the
# middle of a pin would bring its M4 pad within the wide-rail spacing of the
# power rail beside the pin.
set grid_x 0.432
set track_x 0.012
set pitch_x 0.048
set grid_y 2.16

# Columns are paired with their pin edges facing one channel of rows, where the
# read mux and the write fan-out of both columns are placed. Rows under 14 um
# get no tap cells, so the channel is wider.
set channel_width 15.0

proc snap_up {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

# Moves x up to the next point where the pin middle lies halfway between M5
# tracks. pin_x is the pin middle relative to the placed macro.
proc pin_clear_x {x pin_x} {
  upvar grid_x grid_x track_x track_x pitch_x pitch_x
  set x [snap_up $x $grid_x]
  set phase [expr {fmod($x + $pin_x - $track_x - $pitch_x / 2, $pitch_x)}]
  if {$phase < 0} {
    set phase [expr {$phase + $pitch_x}]
  }
  if {$phase > 1e-6 && $pitch_x - $phase > 1e-6} {
    set x [expr {$x + $pitch_x - $phase}]
  }
  return [format %.3f $x]
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_top [ord::dbu_to_microns [$core yMax]]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set origin_x [expr {$core_left + $halo_x}]
set origin_y [snap_up [expr {[ord::dbu_to_microns [$core yMin]] + $halo_y}] $grid_y]

# RAM ARRAYS
# Every macro belongs to one RAM wrapper, at one bank and column of its array.
# Its signal pins are on the left edge.
set arrays [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {^(.*)\.g_macros\.bank\\?\[([0-9]+)\\?\]\.column\\?\[([0-9]+)\\?\]} $name -> ram bank column]} {
    error "macro_placement.tcl: no RAM, bank and column in $name"
  }
  if {![dict exists $arrays $ram]} {
    dict set arrays $ram [dict create banks 0 columns 0 width 0 height 0 pin_x 0 macros {}]
  }
  set pin_middle ""
  foreach term [$master getMTerms] {
    if {[$term getSigType] eq "SIGNAL"} {
      set box [lindex [[lindex [$term getMPins] 0] getGeometry] 0]
      set pin_middle [ord::dbu_to_microns [expr {([$box xMin] + [$box xMax]) / 2}]]
      break
    }
  }
  dict with arrays $ram {
    set banks [expr {max($banks, $bank + 1)}]
    set columns [expr {max($columns, $column + 1)}]
    set width [expr {max($width, [ord::dbu_to_microns [$master getWidth]])}]
    set height [expr {max($height, [ord::dbu_to_microns [$master getHeight]])}]
    lappend macros [list $name $bank $column]
  }
  dict set arrays $ram pin_x $pin_middle
}

# SHELVES
# Arrays go largest first from the lower left corner, side by side while they
# fit the core width, each bank a row of column pairs. An array that does not
# fit starts a shelf above the tallest array of the last one.
set sizes {}
foreach ram [lsort [dict keys $arrays]] {
  lappend sizes [list [expr {[dict get $arrays $ram banks] * [dict get $arrays $ram columns]}] $ram]
}
set order {}
foreach entry [lsort -integer -decreasing -index 0 $sizes] {
  lappend order [lindex $entry 1]
}

set cursor_x $origin_x
set shelf_y $origin_y
set shelf_height 0
foreach ram $order {
  dict with arrays $ram {
    set pairs [expr {($columns + 1) / 2}]
    set bank_pitch [snap_up [expr {$height + 2 * $halo_y}] $grid_y]
    set array_height [expr {$banks * $bank_pitch}]
  }
  set width [dict get $arrays $ram width]
  set pin_x [dict get $arrays $ram pin_x]
  set mirrored_pin_x [expr {$width - $pin_x}]

  # Left column mirrored, channel, right column, halos to the next pair
  set pair_width [expr {2 * $width + 2 * $halo_x + $channel_width}]
  set array_width [expr {$pairs * ($pair_width + 2 * $halo_x) - 2 * $halo_x}]
  if {$cursor_x > $origin_x && $cursor_x + $array_width > $core_right - $halo_x} {
    set cursor_x $origin_x
    set shelf_y [expr {$shelf_y + $shelf_height}]
    set shelf_height 0
  }

  set left_x {}
  set right_x {}
  set x $cursor_x
  for {set pair 0} {$pair < $pairs} {incr pair} {
    set left [pin_clear_x $x $mirrored_pin_x]
    set right [pin_clear_x [expr {$left + $width + 2 * $halo_x + $channel_width}] $pin_x]
    lappend left_x $left
    lappend right_x $right
    set x [expr {$right + $width + 2 * $halo_x}]
  }
  set end_x [expr {$x - $halo_x}]
  if {$end_x > $core_right || $shelf_y + $array_height - $halo_y > $core_top} {
    error "macro_placement.tcl: $ram does not fit the core"
  }

  foreach macro [dict get $arrays $ram macros] {
    lassign $macro name bank column
    set pair [expr {$column / 2}]
    set y [format %.3f [expr {$shelf_y + $bank * $bank_pitch}]]
    if {$column % 2 == 0} {
      place_macro -macro_name $name -location [list [lindex $left_x $pair] $y] -orientation MY -exact
    } else {
      place_macro -macro_name $name -location [list [lindex $right_x $pair] $y] -orientation R0 -exact
    }
  }
  puts [format "macro_placement.tcl: %s at (%.3f, %.3f) to (%.3f, %.3f), %d banks of %d columns" \
    $ram $cursor_x $shelf_y $end_x [expr {$shelf_y + $array_height - 2 * $halo_y}] \
    [dict get $arrays $ram banks] [dict get $arrays $ram columns]]
  set cursor_x [expr {$end_x + $halo_x}]
  set shelf_height [expr {max($shelf_height, $array_height)}]
}

# PLACEMENT GRID
# Register files stay in R0 with their origin on a 2.16 um grid in y, so their
# M4 pins sit on the M4 tracks and the rows line up beside them. A flipped
# register file puts the pins half a track off.
# In x the origin is half an M5 pitch off the M5 tracks. A via dropped onto a
# pin at the left edge then reaches the M4 power rail 24 nm to its right, so
# the router must take the via to the left of the pin.
set grid_x 0.432
set offset_x 0.024
set grid_y 2.16

# The pitch leaves the 2 um halo on both sides plus a routing channel for the
# pins on the left edge.
set column_pitch 12.96
set bank_pitch 38.88

proc snap_up {value step} {
  return [format %.3f [expr {ceil($value / $step - 1e-6) * $step}]]
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set origin_x [expr {[snap_up [expr {[ord::dbu_to_microns [$core xMin]] + 2.0}] $grid_x] + $offset_x}]
set origin_y [snap_up [expr {[ord::dbu_to_microns [$core yMin]] + 2.0}] $grid_y]

# DIRECTORY BANKS AND DATA BUFFER
# Directory banks fill the lower rows, one bank a row. The data buffer takes
# the row above them.
set bank_rows {u_dir 0 u_dbuf 4}
foreach inst [$block getInsts] {
  if {![string match fakeregfile_* [[$inst getMaster] getName]]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {^(u_[a-z]+)\..*bank\\?\[([0-9]+)\\?\]\.column\\?\[([0-9]+)\\?\]} $name -> unit bank column]} {
    error "macro_placement.tcl: no bank and column in $name"
  }
  set row [expr {[dict get $bank_rows $unit] + $bank}]
  set x [expr {$origin_x + $column * $column_pitch}]
  set y [expr {$origin_y + $row * $bank_pitch}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0 -exact
}

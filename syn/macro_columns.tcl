# Macros stand in columns, each turned R0 so that its pins (all on its left
# edge) face a channel of cells. Placed by halo alone, pin edges faced other
# macros across gaps too narrow for their wires.
set block [ord::get_db_block]
set dbu [expr {double([[ord::get_db_tech] getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / $dbu}]
set core_bottom [expr {[$core yMin] / $dbu}]
set core_width [expr {[$core dx] / $dbu}]
set core_top [expr {[$core yMax] / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [find_macros]]

# COLUMN OF EACH MACRO
set column 0
set y [expr {$core_bottom + $halo_y}]
set widest 0.0
set places {}
foreach macro $macros {
  set master [$macro getMaster]
  set width [expr {[$master getWidth] / $dbu}]
  set height [expr {[$master getHeight] / $dbu}]
  set widest [expr {max($widest, $width)}]
  if {$y + $height + $halo_y > $core_top} {
    incr column
    set y [expr {$core_bottom + $halo_y}]
  }
  if {$y + $height + $halo_y > $core_top} {
    error "macro_columns: [$macro getName] is taller than the core"
  }
  lappend places [list $macro $column $y]
  set y [expr {$y + $height + 2 * $halo_y}]
}
set columns [expr {$column + 1}]

# CHANNELS
set channel [expr {($core_width - $columns * $widest - $halo_x) / $columns}]
if {$channel < 4 * $halo_x} {
  error "macro_columns: $columns columns leave channels of $channel um"
}
foreach place $places {
  lassign $place macro column y
  set x [expr {$core_left + ($column + 1) * $channel + $column * $widest}]
  place_macro -macro_name [$macro getName] -location [list $x $y] -orientation R0
  $macro setPlacementStatus FIRM
}
puts "macro_columns: [llength $macros] macros in $columns columns, channels of [format %.1f $channel] um"

# Completion RAM macros of the two channels, one row a channel and four
# columns, all turned the same way. Each pin edge faces a channel of its own,
# as in pnr/macro_columns.tcl. Placed by the macro placer, one macro of
# channel 1 faced the next across a 6 um gap and the router left violations
# along its pins. The staging buffer tiles of both ports take a row of their
# own between the two channels, placed the same way.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set grid [expr {round(0.432 * $dbu)}]
set margin [expr {round(10.0 * $dbu)}]
set columns 4

set core_width [expr {[$core xMax] - [$core xMin] - 2 * $margin}]
set core_height [expr {[$core yMax] - [$core yMin]}]
set pitch [expr {$core_width / $columns}]

# TILES
set ram_tiles {}
set stage_tiles {}
set stage_columns 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[regexp {gen_chan\\?\[(\d+)\\?\].*gen_column\\?\[(\d+)\\?\]} $name -> chan column]} {
    lappend ram_tiles [list $inst $chan $column]
  } elseif {[regexp {gen_stage\\?\[(\d+)\\?\].*gen_row\\?\[(\d+)\\?\]\.gen_column\\?\[(\d+)\\?\]} \
      $name -> port row column]} {
    if {$row != 0} {
      error "staging buffer tile $name is past the one row that this placement has"
    }
    lappend stage_tiles [list $inst $port $column]
    set stage_columns [expr {max($stage_columns, $column + 1)}]
  } else {
    error "macro $name is neither a completion RAM nor a staging buffer tile"
  }
}

proc place_tile {inst x y} {
  upvar grid grid dbu dbu macros macros
  set x [expr {($x / $grid) * $grid}]
  set y [expr {($y / $grid) * $grid}]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  lappend macros $inst
  puts [format "macro %s at %.3f %.3f" [$inst getName] [expr {double($x) / $dbu}] \
    [expr {double($y) / $dbu}]]
}

# COMPLETION RAM ROWS
# Channel 0 is centred at a quarter of the core height, channel 1 at three
# quarters
set macros {}
foreach tile $ram_tiles {
  lassign $tile inst chan column
  set master [$inst getMaster]
  set x [expr {[$core xMin] + $margin + ($column + 1) * $pitch - [$master getWidth]}]
  set y [expr {[$core yMin] + (2 * $chan + 1) * $core_height / 4 - [$master getHeight] / 2}]
  place_tile $inst $x $y
}

# STAGING BUFFER ROW
# One slot a tile across the core width, port 0 first, centred at half the
# core height
set stage_count [expr {[llength $stage_tiles] ? [llength $stage_tiles] : 1}]
set stage_pitch [expr {$core_width / $stage_count}]
foreach tile $stage_tiles {
  lassign $tile inst port column
  set master [$inst getMaster]
  set slot [expr {$port * $stage_columns + $column}]
  set x [expr {[$core xMin] + $margin + ($slot + 1) * $stage_pitch - [$master getWidth]}]
  set y [expr {[$core yMin] + $core_height / 2 - [$master getHeight] / 2}]
  place_tile $inst $x $y
}

# PIN EDGES
# M5 is blocked over every pin edge, so pins are reached on M4 from the
# channel and not by a via that lands on the macro's own power stripes
set m5 [[ord::get_db_tech] findLayer M5]
set inside [expr {round(0.12 * $dbu)}]
set outside [expr {round(0.06 * $dbu)}]
foreach inst $macros {
  set box [$inst getBBox]
  odb::dbObstruction_create $block $m5 [expr {[$box xMin] - $outside}] [$box yMin] \
    [expr {[$box xMin] + $inside}] [$box yMax]
}

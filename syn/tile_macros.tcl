# Tile rows of a RAM tile tree

# Collect the tiles in name order
# The tiles of one tree are alike, so name order keeps the tiles of each
# group side by side.
set block [ord::get_db_block]
set tiles {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend tiles [$inst getName]
  }
}
set tiles [lsort -dictionary $tiles]
if { [llength $tiles] == 0 } {
  error "tile_macros: no macro in the design"
}

# Measure the tile and the core
set master [[$block findInst [lindex $tiles 0]] getMaster]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set tile_width [expr { [$master getWidth] / double($dbu) }]
set tile_height [expr { [$master getHeight] / double($dbu) }]
set core [$block getCoreArea]
set core_width [expr { [$core dx] / double($dbu) }]
set core_height [expr { [$core dy] / double($dbu) }]
set tile_share [expr { [llength $tiles] * $tile_width * $tile_height / ($core_width * $core_height) }]
puts [format "tile_macros: %d tiles take %.0f%% of the %.1f x %.1f um core" \
  [llength $tiles] [expr { 100 * $tile_share }] $core_width $core_height]

# Keep at least half of the core for the cells
# The group registers, their buffers and the read tree need room beside
# their own tiles.
if { $tile_share > 0.5 } {
  error "tile_macros: the tiles take more than half of the core"
}

# Butt the halos of neighboring tiles in a row
# The pins are on the left edge of a tile and are reached on M4 across the
# halo. The cells go to the channels between tile rows instead.
set pitch_x [expr { $tile_width + 2 * $halo_x }]
set columns [expr { int($core_width / $pitch_x) }]
if { $columns < 1 } {
  error "tile_macros: the core is narrower than one tile"
}
set rows [expr { ([llength $tiles] + $columns - 1) / $columns }]

# Spread the tile rows down the whole core
# Each tile row sits in the middle of its own pitch, so that the first row
# also has free cell rows above it. Cells placed beside the tile pins land
# inside the halos, where the rows are cut, and the legalizer moves a cell
# at most 100 rows (27 um), so no point of a tile row may be further than
# that from a channel.
set pitch_y [expr { $core_height / $rows }]
set channel [expr { $pitch_y - $tile_height - 2 * $halo_y }]
if { $channel < 10.0 } {
  error [format "tile_macros: a %.1f um channel between tile rows is too narrow" $channel]
}

# Place each row from the left, top row first
set left [expr { [$core xMin] / double($dbu) + $halo_x }]
set top [expr { [$core yMax] / double($dbu) - $channel / 2 - $halo_y - $tile_height }]
set index 0
foreach name $tiles {
  set x [expr { $left + ($index % $columns) * $pitch_x }]
  set y [expr { $top - ($index / $columns) * $pitch_y }]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
puts [format "tile_macros: placed %d tiles in %d rows of %d with %.1f um channels" \
  [llength $tiles] $rows $columns $channel]

# ============================================================================
# stride_bank_macros.tcl
# Table macro array of the stride bank layout
# ============================================================================

# ----------------------------------------------------------------------------
# Array geometry
# ----------------------------------------------------------------------------
# Each slice gets a pair of macro columns facing one channel, which holds the
# slice's write-mask registers, the clock leaf buffers and the hold buffers.
# The macro pins sit on one long edge, so the left column is mirrored. Table
# t sits in row t mod 4 of the left (t < 4) or right column, which keeps the
# address register of a table on one row. Neighbouring pairs abut back to
# back, as those edges carry no pins.
set channel_width 22.0

set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]
set core   [$block getCoreArea]
set master [[ord::get_db] findMaster fakeregfile_64x64]
set macro_width  [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

set macros {}
set slices 0
set tables 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_64x64"} {
    continue
  }
  set name [$inst getName]
  set plain [string map {\\ {}} $name]
  if {![regexp {g_table\[([0-9]+)\].*g_col\[([0-9]+)\]} $plain -> table slice]} {
    error "table macro with unexpected name $name"
  }
  lappend macros [list $name $table $slice]
  set slices [expr {max($slices, $slice + 1)}]
  set tables [expr {max($tables, $table + 1)}]
}
set rows [expr {($tables + 1) / 2}]
if {[llength $macros] != $tables * $slices} {
  error "expected [expr {$tables * $slices}] table macros, found [llength $macros]"
}

# Macro pitches are rounded up to the placement grid, as place_macro snaps
# each macro and refuses one that then touches its neighbour.
set site_width [expr {double([[[lindex [$block getRows] 0] getSite] getWidth]) / $dbu}]
set row_height [expr {double([[[lindex [$block getRows] 0] getSite] getHeight]) / $dbu}]
set column_pitch [expr {$site_width * ceil($macro_width / $site_width + 1)}]
set row_pitch    [expr {$row_height * ceil($macro_height / $row_height)}]
set channel_width [expr {$site_width * ceil($channel_width / $site_width)}]

set pair_width   [expr {2 * $column_pitch + $channel_width}]
set array_width  [expr {$slices * $pair_width}]
set array_height [expr {$rows * $row_pitch}]
set core_width   [expr {double([$core dx]) / $dbu}]
set core_height  [expr {double([$core dy]) / $dbu}]
if {$array_width > $core_width || $array_height > $core_height} {
  error "table array of $array_width x $array_height um exceeds the core"
}

# Array centred in the core
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set origin_x [expr {$core_x + $site_width * round(($core_width - $array_width) / 2 / $site_width)}]
set origin_y [expr {$core_y + $row_height * round(($core_height - $array_height) / 2 / $row_height)}]

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------
foreach macro $macros {
  lassign $macro name table slice
  set row  [expr {$table % $rows}]
  set side [expr {$table / $rows}]
  set x [expr {$origin_x + $slice * $pair_width + $side * ($column_pitch + $channel_width)}]
  set y [expr {$origin_y + $row * $row_pitch}]
  set orientation [expr {$side == 0 ? "MY" : "R0"}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}

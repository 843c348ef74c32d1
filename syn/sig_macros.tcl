# ============================================================================
# sig_macros.tcl
# Table macro array of the matcher's index and verify layouts
# ============================================================================

# ----------------------------------------------------------------------------
# Array geometry
# ----------------------------------------------------------------------------
# The macro pins sit on one long edge, so macros stand in pairs of columns
# that face a channel, the left one mirrored. A table word tiled over several
# macros takes neighbouring pairs, and the lanes of a verify table are stacked
# in rows, so the channel of a pair holds the address and write-data
# registers of its columns and the compare logic of every lane. The pilot
# copies of the index fill the pairs of one row. Pairs abut back to back, as
# those edges carry no pins.
set channel_width 22.0

set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]
set core   [$block getCoreArea]
set master [[ord::get_db] findMaster fakeram7_2048x39]
set macro_width  [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

# Each macro gets a class, a slot within its class and a row
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeram7_2048x39"} {
    continue
  }
  set name  [$inst getName]
  set plain [string map {\\ {}} $name]
  if {[regexp {g_class\[([0-9]+)\].*g_lane\[([0-9]+)\].*g_col\[([0-9]+)\]} $plain -> cls lane col]} {
    lappend macros [list $name $cls $col $lane]
  } elseif {[regexp {g_class\[([0-9]+)\].*g_copy\[([0-9]+)\].*g_col\[([0-9]+)\]} $plain -> cls copy col]} {
    if {$col != 0} {
      error "pilot macro $name wider than one column"
    }
    lappend macros [list $name $cls $copy 0]
  } else {
    error "table macro with unexpected name $name"
  }
}
if {[llength $macros] == 0} {
  error "no table macros found"
}

# Pairs per class, classes left to right in class order
array set class_slots {}
set rows 0
foreach macro $macros {
  lassign $macro name cls slot row
  if {![info exists class_slots($cls)] || $slot + 1 > $class_slots($cls)} {
    set class_slots($cls) [expr {$slot + 1}]
  }
  set rows [expr {max($rows, $row + 1)}]
}
set pairs 0
foreach cls [lsort -integer [array names class_slots]] {
  set first_pair($cls) $pairs
  incr pairs [expr {($class_slots($cls) + 1) / 2}]
}
if {[llength $macros] > 2 * $pairs * $rows} {
  error "[llength $macros] table macros do not fit $pairs pairs of $rows rows"
}

# Macro pitches are rounded up to the placement grid, as place_macro snaps
# each macro and refuses one that then touches its neighbour.
set site_width [expr {double([[[lindex [$block getRows] 0] getSite] getWidth]) / $dbu}]
set row_height [expr {double([[[lindex [$block getRows] 0] getSite] getHeight]) / $dbu}]
set column_pitch  [expr {$site_width * ceil($macro_width / $site_width + 1)}]
set row_pitch     [expr {$row_height * ceil($macro_height / $row_height)}]
set channel_width [expr {$site_width * ceil($channel_width / $site_width)}]

set pair_width   [expr {2 * $column_pitch + $channel_width}]
set array_width  [expr {$pairs * $pair_width}]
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
  lassign $macro name cls slot row
  set pair [expr {$first_pair($cls) + $slot / 2}]
  set side [expr {$slot % 2}]
  set x [expr {$origin_x + $pair * $pair_width + $side * ($column_pitch + $channel_width)}]
  set y [expr {$origin_y + $row * $row_pitch}]
  set orientation [expr {$side == 0 ? "MY" : "R0"}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}

# ============================================================================
# kr_jac_macros.tcl : PE array and microcode RAM placement
# ============================================================================

# The PEs sit in a 4x4 grid in their array order, row 0 at the top and all
# in R0, because their pin sides face their neighbours. The register files
# of the microcode RAM line the bottom edge under the array. Every macro is
# fixed here, so the macro placer has nothing left to place.
set channel 12.0

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

# ----------------------------------------------------------------------------
# Macros by kind
# ----------------------------------------------------------------------------

set pes  {}
set rams {}
set side 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[regexp {g_row\\?\[([0-9]+)\\?\]\.g_col\\?\[([0-9]+)\\?\]} [$inst getName] -> row col]} {
    lappend pes [list $inst $row $col]
    set side [expr {max($side, $row + 1, $col + 1)}]
    set pe_w [expr {double([$master getWidth]) / $dbu}]
    set pe_h [expr {double([$master getHeight]) / $dbu}]
  } else {
    lappend rams $inst
  }
}
if {[llength $pes] != $side * $side} {
  error "found [llength $pes] PE instances for a $side by $side array"
}

# ----------------------------------------------------------------------------
# PE array
# ----------------------------------------------------------------------------

set array_w [expr {$side * $pe_w + ($side - 1) * $channel}]
set array_h [expr {$side * $pe_h + ($side - 1) * $channel}]
set array_lx [expr {$core_lx + ($core_ux - $core_lx - $array_w) / 2}]
set array_uy [expr {$core_uy - $channel}]
if {$array_lx < $core_lx + $channel || $array_uy - $array_h < $core_ly + 4 * $channel} {
  error [format "PE array of %.1f by %.1f um does not fit the core" $array_w $array_h]
}

foreach pe $pes {
  lassign $pe inst row col
  set x [expr {$array_lx + $col * ($pe_w + $channel)}]
  set y [expr {$array_uy - ($row + 1) * $pe_h - $row * $channel}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}

# ----------------------------------------------------------------------------
# Register files
# ----------------------------------------------------------------------------

set x [expr {$array_lx}]
foreach inst $rams {
  set master [$inst getMaster]
  place_macro -macro_name [$inst getName] -location [list $x [expr {$core_ly + $channel}]] \
    -orientation R0
  set x [expr {$x + double([$master getWidth]) / $dbu + $channel}]
}

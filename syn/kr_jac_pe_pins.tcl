# ============================================================================
# kr_jac_pe_pins.tcl : PE pin sides for the array
# ============================================================================

# Neighbour links leave on the side that faces the neighbour, and each
# broadcast on the side along which it runs, so the array top wires them
# across one channel. Edge loopbacks stay on one side.
proc kr_pins {patterns} {
  set names {}
  foreach bterm [[ord::get_db_block] getBTerms] {
    foreach pattern $patterns {
      if {[string match $pattern [$bterm getName]]} {
        lappend names [$bterm getName]
      }
    }
  }
  return $names
}

set pin_sides [list \
  top    {i_row_from_up* o_row_first* o_row_third*} \
  bottom {i_row_from_down* o_row_last* o_theta* i_theta_* o_block* i_temp_block*} \
  left   {i_col_from_left* o_col_first* o_col_third*} \
  right  {i_col_from_right* o_col_last* o_phi* i_phi_*}]

foreach {side patterns} $pin_sides {
  set_io_pin_constraint -region $side:* -pin_names [kr_pins $patterns]
}

# ============================================================================
# pnr_report.tcl : extraction, timing and routing figures of a layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc

set_propagated_clock [all_clocks]

set report_dir $::env(REPORTS_DIR)
set summary    [open $report_dir/kr_pnr_summary.rpt w]

# Netlist for gate-level simulation, without fill and tap cells
write_verilog -remove_cells [find_physical_only_masters] $::env(RESULTS_DIR)/kr_pnr.v

# ----------------------------------------------------------------------------
# Extraction
# ----------------------------------------------------------------------------

# One extraction rule set covers the platform, so both corners read the same
# parasitics and differ in their cell libraries only.
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/kr_pnr.spef
file delete $::env(DESIGN_NAME).totCap

foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/kr_pnr.spef
}

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

set block         [ord::get_db_block]
set dbu           [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cell_count    0
set macro_count   0
set cell_area     0.0
set macro_area    0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $inst_area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $inst_area}]
  }
}

set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

puts $summary [format "unit %s" $::env(DESIGN_NAME)]
puts $summary [format "cells %d" $cell_count]
puts $summary [format "macros %d" $macro_count]
puts $summary [format "cell_area %.1f" $cell_area]
puts $summary [format "macro_area %.1f" $macro_area]
puts $summary [format "core_area %.1f" $core_area]
puts $summary [format "utilisation %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with more than one pin and no wire was left unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts $summary [format "unrouted_nets %d" $unrouted]

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set path_file $report_dir/kr_pnr_paths_$corner.rpt

  report_checks -path_delay max -scenes $corner -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $path_file
  report_checks -path_delay min -scenes $corner -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $path_file

  puts $summary [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" \
    $corner \
    [sta::worst_slack -corner $corner -max] \
    [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] \
    [sta::total_negative_slack -corner $corner -min]]
}

puts $summary "end"
close $summary

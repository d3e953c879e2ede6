# ============================================================================
# report.tcl : cell count, area and slack of a synthesized unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_dir $::env(REPORTS_DIR)
set unit       $::env(DESIGN_NAME)

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

set block       [ord::get_db_block]
set dbu         [$block getDbUnitsPerMicron]
set cell_count  0
set macro_count 0
set area        0.0
set macro_area  0.0

foreach inst [$block getInsts] {
  set master    [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  incr cell_count
  set area [expr {$area + $inst_area}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $inst_area}]
  }
}

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

set summary {}

foreach corner $::env(CORNERS) {
  set path_file $report_dir/kr_paths_$corner.rpt

  report_checks -path_delay max -scenes $corner -group_path_count 3 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $path_file
  report_checks -path_delay min -scenes $corner -group_path_count 3 \
    -endpoint_path_count 1 -digits 1 >> $path_file
  report_checks -path_delay max -scenes $corner -group_path_count 2000 \
    -endpoint_path_count 1 -slack_max 0 -format summary -digits 1 \
    > $report_dir/kr_failing_$corner.rpt

  report_checks -path_delay max -scenes $corner -from [get_ports i_rst_n] \
    -group_path_count 1 -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $path_file

  puts "\n==== $corner worst setup paths (full paths in $path_file)"
  report_checks -path_delay max -scenes $corner -group_path_count 3 \
    -endpoint_path_count 1 -format summary -digits 1
  puts "\n==== $corner worst setup path from i_rst_n"
  report_checks -path_delay max -scenes $corner -from [get_ports i_rst_n] \
    -group_path_count 1 -endpoint_path_count 1 -format summary -digits 1

  set setup [sta::worst_slack -corner $corner -max]
  set hold  [sta::worst_slack -corner $corner -min]
  set tns   [sta::total_negative_slack -corner $corner -max]
  lappend summary [format "%-3s setup WNS %8.1f ps  TNS %10.1f ps  hold WNS %8.1f ps" \
    $corner $setup $tns $hold]
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

puts "\n==== $unit"
puts [format "cells %d (macros %d)  area %.1f um^2 (macros %.1f um^2)" \
  $cell_count $macro_count $area $macro_area]
foreach line $summary {
  puts $line
}

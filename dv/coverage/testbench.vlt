// ============================================================================
// testbench.vlt : no line coverage points in testbench code
// ============================================================================
`verilator_config

// Cover properties and covergroups in these files are still counted
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "formal/*"
coverage_off -file "*/formal/*"

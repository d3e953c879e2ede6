`verilator_config
// Package constants are shared by every unit, so each build uses only some
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/kr_pkg.sv"
// Size parameters NR_MAX and ND_MAX override the package defaults of the same name on purpose
lint_off -rule VARHIDDEN -file "*" -match "*'NR_MAX'*"
lint_off -rule VARHIDDEN -file "*" -match "*'ND_MAX'*"

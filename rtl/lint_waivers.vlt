`verilator_config
// Package constants are shared by every unit, so each build uses only some
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/kr_pkg.sv"

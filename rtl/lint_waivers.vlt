`verilator_config
// Package constants are shared by every unit, so each build uses only some
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/kr_pkg.sv"
// Size parameters NR_MAX and ND_MAX override the package defaults of the same name on purpose
lint_off -rule VARHIDDEN -file "*" -match "*'NR_MAX'*"
lint_off -rule VARHIDDEN -file "*" -match "*'ND_MAX'*"
// Stages without a twiddle multiplier leave the butterfly's twiddle index open
lint_off -rule UNUSEDSIGNAL -file "*rtl/rfft/kr_fft_sdf.sv" -match "*bf_tw_index*"
// The same package waiver for builds that name their files by relative path
lint_off -rule UNUSEDPARAM -file "rtl/pkg/kr_pkg.sv"
// kr_cfar latches only the CFAR fields and sizes of the starting frame context
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfar/kr_cfar.sv" -match "*'cfg'*"
// The alignment shift is at least three, so the top bits of the shifted mantissa are zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfar/kr_cfar_align.sv" -match "*'shifted'*"
// Proof harness registers start from a declared value, which the solver takes as the first state
lint_off -rule PROCASSINIT -file "*formal/*"
// The flop limit of the RAM wrapper only steers the synthesis mapping
lint_off -rule UNUSEDPARAM -file "*rtl/common/kr_ram_1r1w.sv" -match "*FLOP_MAX_BITS*"

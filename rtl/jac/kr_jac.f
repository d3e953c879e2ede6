rtl/jac/kr_jac_pkg.sv
rtl/jac/kr_jac_step_rom.sv
rtl/jac/kr_jac_gain_rom.sv
rtl/jac/kr_jac_cordic.sv
rtl/jac/kr_jac_pe.sv
rtl/jac/kr_jac_seq.sv
rtl/jac/kr_jac.sv

-f rtl/jac/kr_jac_unit.f
dv/jac/tb_jac_cordic.sv

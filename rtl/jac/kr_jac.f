rtl/jac/kr_jac.sv

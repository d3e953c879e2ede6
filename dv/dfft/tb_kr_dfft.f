-f rtl/dfft/kr_dfft_unit.f
dv/dfft/tb_kr_dfft.sv

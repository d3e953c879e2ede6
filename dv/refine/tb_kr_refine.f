-f rtl/refine/kr_refine_unit.f
dv/refine/tb_kr_refine.sv

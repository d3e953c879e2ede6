-f rtl/cov/kr_cov_unit.f
dv/cov/tb_kr_cov.sv

-f rtl/common/common.f
dv/common/ram_pair_check.sv
dv/common/ram_1rw_check.sv
dv/common/tb_kr_ram.sv

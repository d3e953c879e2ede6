-f rtl/ctl/kr_ctl_unit.f
dv/common/kr_tb_axi_if.sv
dv/ctl/kr_tb_axi_mem.sv
dv/ctl/tb_axi_mgr.sv
dv/ctl/tb_axi_mgr_cover.sv

-f rtl/ctl/kr_ctl_unit.f
+define+TB_CTL_ERR_CLASS
dv/common/kr_tb_axi_if.sv
dv/ctl/kr_tb_axi_mem.sv
dv/ctl/tb_ctl.sv

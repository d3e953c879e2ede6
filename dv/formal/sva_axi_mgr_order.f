-f dv/ctl/tb_axi_mgr.f
formal/ctl/kr_axi_rob_props.sv
formal/ctl/kr_axi_rob_bind.sv
formal/ctl/kr_axi_mgr_props.sv
formal/ctl/kr_axi_mgr_bind.sv

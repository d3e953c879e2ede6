-f dv/ctl/tb_ctl_ring.f
formal/ctl/kr_ctl_regs_props.sv
formal/ctl/kr_ctl_sched_props.sv
formal/ctl/kr_ctl_regs_bind.sv
formal/ctl/kr_ctl_sched_bind.sv
formal/ctl/kr_axi_rob_props.sv
formal/ctl/kr_axi_rob_bind.sv
formal/ctl/kr_axi_mgr_props.sv
formal/ctl/kr_axi_mgr_bind.sv

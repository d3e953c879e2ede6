-f dv/ctl/tb_ctl_regs.f
formal/ctl/kr_ctl_regs_props.sv
formal/ctl/kr_ctl_sched_props.sv
formal/ctl/kr_ctl_regs_bind.sv
formal/ctl/kr_ctl_sched_bind.sv

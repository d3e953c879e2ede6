rtl/ctl/kr_ctl_pkg.sv
rtl/ctl/kr_ctl_counter.sv
rtl/ctl/kr_axi_rob.sv
rtl/ctl/kr_axi_mgr.sv
rtl/ctl/kr_ctl_regs.sv
rtl/ctl/kr_ctl_ring.sv
rtl/ctl/kr_ctl_sched.sv
rtl/ctl/kr_ctl_pcw.sv
rtl/ctl/kr_ctl.sv

rtl/pkg/kr_pkg.sv
rtl/ctl/kr_ctl_pkg.sv
rtl/ctl/kr_ctl_counter.sv
rtl/ctl/kr_ctl_sched.sv
formal/ctl/kr_ctl_sched_props.sv
formal/ctl/kr_ctl_sched_formal.sv
formal/ctl/kr_ctl_sched_bind.sv

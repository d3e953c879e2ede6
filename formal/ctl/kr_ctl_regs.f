rtl/pkg/kr_pkg.sv
rtl/ctl/kr_ctl_pkg.sv
rtl/ctl/kr_ctl_counter.sv
rtl/ctl/kr_ctl_regs.sv
formal/ctl/kr_ctl_regs_props.sv
formal/ctl/kr_ctl_regs_formal.sv
formal/ctl/kr_ctl_regs_bind.sv

[tasks]
prove

[options]
mode prove
depth 2
timeout 1500

[engines]
smtbmc --nomem boolector

[script]
read_slang -D FORMAL -D SYNTHESIS --top kr_ctl_regs_formal -f formal/ctl/kr_ctl_regs.f
prep -top kr_ctl_regs_formal

[files]
rtl/pkg/kr_pkg.sv rtl/pkg/kr_pkg.sv
rtl/ctl/kr_ctl_pkg.sv rtl/ctl/kr_ctl_pkg.sv
rtl/ctl/kr_ctl_counter.sv rtl/ctl/kr_ctl_counter.sv
rtl/ctl/kr_ctl_regs.sv rtl/ctl/kr_ctl_regs.sv
formal/ctl/kr_ctl_regs_props.sv formal/ctl/kr_ctl_regs_props.sv
formal/ctl/kr_ctl_regs_formal.sv formal/ctl/kr_ctl_regs_formal.sv
formal/ctl/kr_ctl_regs_bind.sv formal/ctl/kr_ctl_regs_bind.sv
formal/ctl/kr_ctl_regs.f formal/ctl/kr_ctl_regs.f

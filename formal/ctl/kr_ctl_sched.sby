[tasks]
control
descriptor

[options]
mode prove
depth 2
timeout 1500

[engines]
smtbmc --nomem boolector

[script]
control: read_slang -D FORMAL -D SYNTHESIS --top kr_ctl_sched_formal -f formal/ctl/kr_ctl_sched.f
descriptor: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_DESCRIPTOR --top kr_ctl_sched_formal -f formal/ctl/kr_ctl_sched.f
prep -top kr_ctl_sched_formal

[files]
rtl/pkg/kr_pkg.sv rtl/pkg/kr_pkg.sv
rtl/ctl/kr_ctl_pkg.sv rtl/ctl/kr_ctl_pkg.sv
rtl/ctl/kr_ctl_counter.sv rtl/ctl/kr_ctl_counter.sv
rtl/ctl/kr_ctl_sched.sv rtl/ctl/kr_ctl_sched.sv
formal/ctl/kr_ctl_sched_props.sv formal/ctl/kr_ctl_sched_props.sv
formal/ctl/kr_ctl_sched_formal.sv formal/ctl/kr_ctl_sched_formal.sv
formal/ctl/kr_ctl_sched_bind.sv formal/ctl/kr_ctl_sched_bind.sv
formal/ctl/kr_ctl_sched.f formal/ctl/kr_ctl_sched.f

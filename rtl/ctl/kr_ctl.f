rtl/ctl/kr_ctl.sv

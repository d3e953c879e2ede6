rtl/cfar/kr_cfar.sv

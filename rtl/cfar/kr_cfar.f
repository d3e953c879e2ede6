rtl/cfar/kr_cfar_align.sv
rtl/cfar/kr_cfar_thresh.sv
rtl/cfar/kr_cfar_doppler.sv
rtl/cfar/kr_cfar_column.sv
rtl/cfar/kr_cfar_range.sv
rtl/cfar/kr_cfar_list.sv
rtl/cfar/kr_cfar_line.sv
rtl/cfar/kr_cfar.sv

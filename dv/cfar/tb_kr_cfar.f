-f rtl/common/common.f
-f rtl/cfar/kr_cfar.f
dv/cfar/tb_kr_cfar.sv
dv/cfar/tb_kr_cfar_cover.sv

-f rtl/common/common.f
-f rtl/cfar/kr_cfar.f
dv/cfar/tb_kr_cfar.sv

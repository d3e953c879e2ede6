-f rtl/common/common.f
-f rtl/ingress/kr_ingress.f
dv/tb/kr_axis_src.sv
dv/common/kr_tb_ingress_driver.sv
dv/ingress/tb_kr_ingress.sv
dv/ingress/tb_kr_ingress_cover.sv

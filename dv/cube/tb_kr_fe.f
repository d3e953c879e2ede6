-f rtl/common/common.f
-f rtl/ingress/kr_ingress.f
-f rtl/rfft/kr_rfft.f
-f rtl/cube/kr_cube.f
dv/common/kr_tb_wr_mem.sv
dv/tb/kr_axis_src.sv
dv/common/kr_tb_ingress_driver.sv
dv/cube/tb_kr_fe.sv

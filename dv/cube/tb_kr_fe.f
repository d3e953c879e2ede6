rtl/pkg/kr_pkg.sv
rtl/common/kr_ram_1rw.sv
rtl/common/kr_ram_1r1w.sv
rtl/common/kr_skid.sv
rtl/common/kr_fifo.sv
-f rtl/ingress/kr_ingress.f
-f rtl/rfft/kr_rfft.f
-f rtl/cube/kr_cube.f
dv/tb/kr_axis_src.sv
dv/cube/tb_kr_fe.sv

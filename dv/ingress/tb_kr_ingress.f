rtl/pkg/kr_pkg.sv
rtl/common/kr_ram_1r1w.sv
rtl/common/kr_skid.sv
rtl/common/kr_fifo.sv
-f rtl/ingress/kr_ingress.f
dv/tb/kr_axis_src.sv
dv/ingress/tb_kr_ingress.sv
dv/ingress/tb_kr_ingress_cover.sv

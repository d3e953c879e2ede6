rtl/ingress/kr_ingress_pkg.sv
rtl/ingress/kr_ingress_port.sv
rtl/ingress/kr_ingress_ctrl.sv
rtl/ingress/kr_ingress_dc.sv
rtl/ingress/kr_ingress_env.sv
rtl/ingress/kr_ingress_taper_rom.sv
rtl/ingress/kr_ingress_mul.sv
rtl/ingress/kr_ingress_blank.sv
rtl/ingress/kr_ingress_win.sv
rtl/ingress/kr_ingress.sv

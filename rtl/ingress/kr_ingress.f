rtl/ingress/kr_ingress.sv

-f rtl/common/common.f
rtl/snap/kr_cmul.sv
-f rtl/afft/kr_afft.f
dv/common/kr_tb_pkg.sv
dv/afft/tb_kr_afft.sv

-f rtl/common/common.f
rtl/snap/kr_cmul.sv
-f rtl/afft/kr_afft.f

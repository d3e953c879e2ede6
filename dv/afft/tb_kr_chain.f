-f rtl/common/common.f
-f rtl/snap/kr_snap.f
-f rtl/afft/kr_afft.f
dv/afft/tb_kr_chain.sv

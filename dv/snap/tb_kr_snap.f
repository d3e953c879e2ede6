-f rtl/common/common.f
-f rtl/snap/kr_snap.f
dv/snap/tb_kr_snap.sv

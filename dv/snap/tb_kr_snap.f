-f rtl/common/common.f
-f rtl/snap/kr_snap.f
dv/common/kr_tb_pkg.sv
dv/common/kr_tb_rd_mem.sv
dv/common/kr_tb_snap_src.sv
dv/snap/tb_kr_snap.sv

rtl/snap/kr_snap_pkg.sv
rtl/snap/kr_cmul.sv
rtl/snap/kr_cordic_stage.sv
rtl/snap/kr_snap_chan.sv
rtl/snap/kr_snap_gather.sv
rtl/snap/kr_snap_grid.sv
rtl/snap/kr_snap.sv

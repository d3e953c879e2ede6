rtl/snap/kr_snap.sv

-f rtl/common/common.f
-f rtl/snap/kr_snap.f

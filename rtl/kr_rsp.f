-f rtl/common/common.f
-f rtl/ingress/kr_ingress.f
-f rtl/rfft/kr_rfft.f
-f rtl/cube/kr_cube.f
-f rtl/dfft/kr_dfft.f
-f rtl/cfar/kr_cfar.f
-f rtl/snap/kr_snap.f
-f rtl/afft/kr_afft.f
-f rtl/jac/kr_jac.f
-f rtl/refine/kr_refine.f
-f rtl/ctl/kr_ctl.f
rtl/top/kr_rsp.sv

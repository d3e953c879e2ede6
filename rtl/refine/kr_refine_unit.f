-f rtl/common/common.f
-f rtl/jac/kr_jac.f
-f rtl/refine/kr_refine.f

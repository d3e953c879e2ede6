-f rtl/common/common.f
-f rtl/cfar/kr_cfar.f

-f rtl/common/common.f
-f rtl/ctl/kr_ctl.f

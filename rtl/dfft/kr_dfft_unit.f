-f rtl/common/common.f
-f rtl/rfft/kr_rfft.f
-f rtl/dfft/kr_dfft.f

-f rtl/common/common.f
-f rtl/cov/kr_cov.f

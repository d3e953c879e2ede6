-f rtl/common/common.f
-f rtl/cube/kr_cube.f

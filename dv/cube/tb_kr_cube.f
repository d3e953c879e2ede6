-f rtl/common/common.f
-f rtl/cube/kr_cube.f
dv/cube/tb_kr_cube.sv
dv/cube/tb_kr_cube_cover.sv

-f rtl/common/common.f
-f rtl/cube/kr_cube.f
dv/common/kr_tb_wr_mem.sv
dv/cube/tb_kr_cube.sv
dv/cube/tb_kr_cube_cover.sv

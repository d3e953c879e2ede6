rtl/pkg/kr_pkg.sv
rtl/common/kr_ram_1r1w.sv
rtl/common/kr_fifo.sv
-f rtl/cube/kr_cube.f
dv/cube/tb_kr_cube.sv
dv/cube/tb_kr_cube_cover.sv

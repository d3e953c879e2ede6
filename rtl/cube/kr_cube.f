rtl/cube/kr_cube_pkg.sv
rtl/cube/kr_cube_pipe.sv
rtl/cube/kr_cube_done.sv
rtl/cube/kr_cube.sv

rtl/cube/kr_cube.sv

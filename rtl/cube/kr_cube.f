rtl/common/kr_secded_enc.sv
rtl/common/kr_secded_dec.sv
rtl/cube/kr_cube_pkg.sv
rtl/cube/kr_cube_pack.sv
rtl/cube/kr_cube_pipe.sv
rtl/cube/kr_cube_stage.sv
rtl/cube/kr_cube_done.sv
rtl/cube/kr_cube.sv

rtl/pkg/kr_pkg.sv
rtl/cube/kr_cube_pkg.sv
rtl/cube/kr_cube_pack.sv
rtl/cube/kr_cube_pipe.sv
formal/cube/kr_cube_pipe_props.sv
formal/cube/kr_cube_pipe_bind.sv
dv/formal/tb_cube_pipe_sva.sv

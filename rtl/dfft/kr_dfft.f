rtl/dfft/kr_dfft_pkg.sv
rtl/dfft/kr_dfft_reader.sv
rtl/dfft/kr_dfft_lane_in.sv
rtl/dfft/kr_dfft_lane_out.sv
rtl/dfft/kr_dfft_power.sv
rtl/dfft/kr_dfft_lane.sv
rtl/dfft/kr_dfft_drain.sv
rtl/dfft/kr_dfft_writer.sv
rtl/dfft/kr_dfft.sv

rtl/rfft/kr_fft_twiddle_rom.sv
rtl/rfft/kr_fft_dot2.sv
rtl/rfft/kr_fft_twiddle_mul.sv
rtl/rfft/kr_fft_bf_stage.sv
rtl/rfft/kr_fft_sdf.sv
rtl/rfft/kr_rfft_lane.sv
rtl/rfft/kr_rfft_pack.sv
rtl/rfft/kr_rfft.sv

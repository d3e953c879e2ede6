rtl/rfft/kr_fft_sdf.sv
rtl/rfft/kr_rfft.sv

-f rtl/common/common.f
-f rtl/rfft/kr_rfft.f
dv/rfft/tb_kr_fft_sdf.sv

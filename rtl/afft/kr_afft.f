rtl/afft/kr_afft_pkg.sv
rtl/afft/kr_afft_twiddle.sv
rtl/afft/kr_afft_sdf_stage.sv
rtl/afft/kr_afft_sdf.sv
rtl/afft/kr_afft_div.sv
rtl/afft/kr_afft_az.sv
rtl/afft/kr_afft_el.sv
rtl/afft/kr_afft_post.sv
rtl/afft/kr_afft_ref.sv
rtl/afft/kr_afft.sv

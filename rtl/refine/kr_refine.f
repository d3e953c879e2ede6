rtl/refine/kr_refine_pkg.sv
rtl/cov/kr_cov_mac.sv
rtl/cov/kr_cov_float.sv
rtl/cov/kr_cov.sv
rtl/music/kr_music_mac.sv
rtl/music/kr_music_peak.sv
rtl/music/kr_music.sv
rtl/refine/kr_refine.sv

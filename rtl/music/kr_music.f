rtl/refine/kr_refine_pkg.sv
rtl/music/kr_music_mac.sv
rtl/music/kr_music_peak.sv
rtl/music/kr_music.sv

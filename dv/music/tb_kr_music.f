-f rtl/music/kr_music_unit.f
dv/music/tb_kr_music.sv

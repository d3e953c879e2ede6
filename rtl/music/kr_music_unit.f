-f rtl/common/common.f
-f rtl/music/kr_music.f

-GDFFT_LIMIT=32
-f dv/ctl/tb_axi_mgr.f

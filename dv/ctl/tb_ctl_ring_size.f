-GNR_MAX=512
-GND_MAX=64
-f dv/ctl/tb_ctl_ring.f

rtl/pkg/kr_pkg.sv
rtl/common/kr_secded_enc.sv
rtl/common/kr_secded_dec.sv
dv/cube/tb_kr_secded_lane.sv
dv/cube/tb_kr_secded.sv

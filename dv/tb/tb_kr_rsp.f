-f rtl/kr_rsp.f
dv/common/kr_tb_axi_if.sv
dv/tb/kr_axi_mem.sv
dv/tb/kr_axis_src.sv
dv/tb/kr_apb_bfm.sv
dv/tb/tb_kr_rsp.sv
dv/tb/tb_kr_rsp_cover.sv

rtl/pkg/kr_pkg.sv
rtl/ctl/kr_ctl_pkg.sv
rtl/common/kr_ram_1r1w.sv
rtl/common/kr_fifo.sv
rtl/common/kr_skid.sv
rtl/ctl/kr_axi_rob.sv
rtl/ctl/kr_axi_mgr.sv
formal/ctl/kr_axi_mgr_props.sv
formal/ctl/kr_axi_mgr_formal.sv

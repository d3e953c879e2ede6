[tasks]
read
write
write_cover
stop
stop_cover

[options]
read: mode prove
read: depth 4
write: mode prove
write: depth 4
write_cover: mode cover
write_cover: depth 30
stop: mode bmc
stop: depth 29
stop_cover: mode cover
stop_cover: depth 24
timeout 1500

[engines]
read: smtbmc --nomem boolector
write: smtbmc yices
write_cover: smtbmc --nomem boolector
stop: abc bmc3
stop_cover: smtbmc --nomem boolector

[script]
read: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_READ --top kr_axi_mgr_formal -f formal/ctl/kr_axi_mgr.f
write: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_WRITE --top kr_axi_mgr_formal -f formal/ctl/kr_axi_mgr.f
write_cover: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_WRITE --top kr_axi_mgr_formal -f formal/ctl/kr_axi_mgr.f
stop: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_STOP -G STOP_BOUND=24 -G OUT_DEPTH=2 -G RD_LEN_LIMIT=2 --top kr_axi_mgr_formal -f formal/ctl/kr_axi_mgr.f
stop_cover: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_STOP -G OUT_DEPTH=2 -G RD_LEN_LIMIT=2 --top kr_axi_mgr_formal -f formal/ctl/kr_axi_mgr.f
prep -top kr_axi_mgr_formal

[files]
rtl/pkg/kr_pkg.sv rtl/pkg/kr_pkg.sv
rtl/ctl/kr_ctl_pkg.sv rtl/ctl/kr_ctl_pkg.sv
rtl/common/kr_ram_1r1w.sv rtl/common/kr_ram_1r1w.sv
rtl/common/kr_fifo.sv rtl/common/kr_fifo.sv
rtl/common/kr_skid.sv rtl/common/kr_skid.sv
rtl/ctl/kr_axi_rob.sv rtl/ctl/kr_axi_rob.sv
rtl/ctl/kr_axi_mgr.sv rtl/ctl/kr_axi_mgr.sv
formal/ctl/kr_axi_mgr_props.sv formal/ctl/kr_axi_mgr_props.sv
formal/ctl/kr_axi_mgr_formal.sv formal/ctl/kr_axi_mgr_formal.sv
formal/ctl/kr_axi_mgr.f formal/ctl/kr_axi_mgr.f

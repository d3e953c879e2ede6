[tasks]
ids
delivery_order
delivery_time
order
order_cover
delivery_order_4id
delivery_time_4id
delivery_order_4id_2beat
delivery_time_4id_2beat

[options]
ids: mode prove
ids: depth 4
delivery_order: mode prove
delivery_order: depth 2
delivery_time: mode prove
delivery_time: depth 2
order: mode bmc
order: depth 14
order_cover: mode cover
order_cover: depth 24
delivery_order_4id: mode prove
delivery_order_4id: depth 2
delivery_time_4id: mode prove
delivery_time_4id: depth 2
delivery_order_4id_2beat: mode prove
delivery_order_4id_2beat: depth 2
delivery_time_4id_2beat: mode prove
delivery_time_4id_2beat: depth 2
timeout 1500

[engines]
ids: smtbmc --nomem boolector
delivery_order: smtbmc --nomem boolector
delivery_time: smtbmc --nomem boolector
order: abc bmc3
order_cover: smtbmc bitwuzla
delivery_order_4id: smtbmc --nomem yices
delivery_time_4id: smtbmc --nomem yices
delivery_order_4id_2beat: smtbmc --nomem boolector
delivery_time_4id_2beat: smtbmc --nomem boolector

[script]
ids: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_IDS --top kr_axi_rob_formal -f formal/ctl/kr_axi_rob.f
delivery_order: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_DELIVERY -D KR_FORMAL_DELIVERY_ORDER -G NUM_CLIENTS=2 -G ID_W=1 --top kr_axi_rob_formal -f formal/ctl/kr_axi_rob.f
delivery_time: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_DELIVERY -D KR_FORMAL_DELIVERY_TIME -G NUM_CLIENTS=2 -G ID_W=1 --top kr_axi_rob_formal -f formal/ctl/kr_axi_rob.f
order: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_ORDER -G NUM_CLIENTS=2 --top kr_axi_rob_formal -f formal/ctl/kr_axi_rob.f
order_cover: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_ORDER -G NUM_CLIENTS=2 --top kr_axi_rob_formal -f formal/ctl/kr_axi_rob.f
delivery_order_4id: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_DELIVERY -D KR_FORMAL_DELIVERY_ORDER -G NUM_CLIENTS=2 -G ID_W=2 --top kr_axi_rob_formal -f formal/ctl/kr_axi_rob.f
delivery_time_4id: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_DELIVERY -D KR_FORMAL_DELIVERY_TIME -G NUM_CLIENTS=2 -G ID_W=2 --top kr_axi_rob_formal -f formal/ctl/kr_axi_rob.f
delivery_order_4id_2beat: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_DELIVERY -D KR_FORMAL_DELIVERY_ORDER -G NUM_CLIENTS=2 -G ID_W=2 -G LEN_W=1 --top kr_axi_rob_formal -f formal/ctl/kr_axi_rob.f
delivery_time_4id_2beat: read_slang -D FORMAL -D SYNTHESIS -D KR_FORMAL_DELIVERY -D KR_FORMAL_DELIVERY_TIME -G NUM_CLIENTS=2 -G ID_W=2 -G LEN_W=1 --top kr_axi_rob_formal -f formal/ctl/kr_axi_rob.f
prep -top kr_axi_rob_formal

[files]
rtl/pkg/kr_pkg.sv rtl/pkg/kr_pkg.sv
rtl/ctl/kr_ctl_pkg.sv rtl/ctl/kr_ctl_pkg.sv
rtl/common/kr_ram_1r1w.sv rtl/common/kr_ram_1r1w.sv
rtl/common/kr_fifo.sv rtl/common/kr_fifo.sv
rtl/ctl/kr_axi_rob.sv rtl/ctl/kr_axi_rob.sv
formal/ctl/kr_axi_rob_props.sv formal/ctl/kr_axi_rob_props.sv
formal/ctl/kr_axi_rob_formal.sv formal/ctl/kr_axi_rob_formal.sv
formal/ctl/kr_axi_rob.f formal/ctl/kr_axi_rob.f

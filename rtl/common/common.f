rtl/pkg/kr_pkg.sv
rtl/common/sim/kr_sram_model.sv
rtl/common/kr_ram_macro.sv
rtl/common/kr_ram_1rw.sv
rtl/common/kr_ram_pair.sv
rtl/common/kr_ram_1r1w.sv
rtl/common/kr_skid.sv
rtl/common/kr_fifo.sv

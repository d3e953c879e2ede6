rtl/pkg/kr_pkg.sv
rtl/common/kr_ram_1rw.sv
rtl/common/kr_ram_1r1w.sv
rtl/common/kr_skid.sv
rtl/common/kr_fifo.sv

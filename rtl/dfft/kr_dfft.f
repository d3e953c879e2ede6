rtl/dfft/kr_dfft.sv

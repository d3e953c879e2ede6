rtl/afft/kr_afft.sv

rtl/cov/kr_cov_mac.sv
rtl/cov/kr_cov_float.sv
rtl/cov/kr_cov.sv

rtl/agu/gj_agu_addr.sv
rtl/agu/gj_agu.sv

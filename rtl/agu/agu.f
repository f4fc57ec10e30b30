rtl/agu/gj_agu_carry.sv
rtl/agu/gj_agu_window.sv
rtl/agu/gj_agu_step.sv
rtl/agu/gj_agu_prot.sv
rtl/agu/gj_agu_addr.sv
rtl/agu/gj_agu.sv

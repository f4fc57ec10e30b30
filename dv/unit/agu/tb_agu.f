rtl/gj_pkg.sv
rtl/common/gj_regfile.sv
rtl/agu/gj_agu_carry.sv
rtl/common/gj_prefix_add.sv
rtl/agu/gj_agu_window.sv
rtl/agu/gj_agu_step.sv
rtl/agu/gj_agu_prot.sv
rtl/agu/gj_agu_addr.sv
rtl/agu/gj_agu.sv
dv/unit/agu/tb_agu.sv

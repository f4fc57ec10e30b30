rtl/gj_pkg.sv
dv/tb/gj_asm_pkg.sv
dv/model/gj_ref_pkg.sv
dv/tb/tb_model.sv

rtl/gj_pkg.sv
dv/tb/gj_asm_pkg.sv
dv/model/gj_ref_pkg.sv
dv/gen/gj_gen_pkg.sv
dv/tb/gj_tests_pkg.sv
dv/tb/gj_kernels_pkg.sv
dv/tb/tb_kernels.sv

rtl/gj_pkg.sv
rtl/common/gj_regfile.sv
rtl/common/gj_prefix_add.sv
rtl/scalar/gj_scalar_alu.sv
rtl/scalar/gj_scalar_ctl.sv
rtl/scalar/gj_scalar.sv
dv/unit/scalar/tb_scalar.sv

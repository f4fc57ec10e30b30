rtl/scalar/gj_scalar_alu.sv
rtl/scalar/gj_scalar_ctl.sv
rtl/scalar/gj_scalar.sv

rtl/gj_pkg.sv
-f rtl/common/common.f
dv/unit/common/tb_gj_rr_arb.sv

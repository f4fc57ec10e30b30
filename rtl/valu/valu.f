rtl/valu/gj_gold_pkg.sv
rtl/valu/gj_valu_gold.sv
rtl/valu/gj_valu.sv

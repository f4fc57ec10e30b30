rtl/gj_pkg.sv
rtl/common/gj_ram_1rw.sv
-f rtl/lsu/lsu.f
dv/unit/lsu/tb_lsu.sv

rtl/gj_pkg.sv
-f rtl/common/common.f
dv/unit/common/tb_gj_ram_1rw.sv

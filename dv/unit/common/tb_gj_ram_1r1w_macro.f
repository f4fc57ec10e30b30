-DGJ_ASAP7_MACROS
rtl/gj_pkg.sv
-f rtl/common/common.f
-f rtl/common/asap7_models.f
dv/unit/common/tb_gj_ram_1r1w.sv

-DGJ_ASAP7_MACROS
-GDepth=2048
-GWidth=256
-GByteWrite=0
rtl/gj_pkg.sv
-f rtl/common/common.f
-f rtl/common/asap7_models.f
dv/unit/common/tb_gj_ram_1rw.sv

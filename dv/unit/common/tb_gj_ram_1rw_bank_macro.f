-DGJ_ASAP7_MACROS
-GDepth=512
-GWidth=128
-GByteWrite=1
rtl/gj_pkg.sv
-f rtl/common/common.f
-f rtl/common/asap7_models.f
dv/unit/common/tb_gj_ram_1rw.sv

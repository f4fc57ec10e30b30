rtl/gj_pkg.sv
-f rtl/common/common.f
-f rtl/ctrl/ctrl.f
dv/unit/ctrl/tb_gj_ctrl_regs.sv

rtl/ctrl/gj_ctrl_thread.sv
rtl/ctrl/gj_ctrl.sv

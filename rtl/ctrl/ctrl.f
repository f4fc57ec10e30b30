rtl/ctrl/gj_ctrl_pkg.sv
rtl/ctrl/gj_ctrl_thread.sv
rtl/ctrl/gj_ctrl_apb.sv
rtl/ctrl/gj_ctrl_events.sv
rtl/ctrl/gj_ctrl_sync.sv
rtl/ctrl/gj_ctrl_perf.sv
rtl/ctrl/gj_ctrl_debug.sv
rtl/ctrl/gj_ctrl.sv

+define+GJ_SVA
rtl/gj_pkg.sv
-f rtl/ctrl/ctrl.f
dv/formal/gj_ctrl_props.sv
dv/formal/tb_props_bench.sv
dv/formal/tb_ctrl_props.sv

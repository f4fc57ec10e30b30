+define+GJ_SVA
rtl/gj_pkg.sv
-f rtl/sched/sched.f
dv/formal/gj_sched_props.sv
dv/formal/tb_props_bench.sv
dv/formal/tb_sched_props.sv

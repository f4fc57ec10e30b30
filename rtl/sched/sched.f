rtl/sched/gj_sched.sv

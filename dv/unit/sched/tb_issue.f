rtl/gj_pkg.sv
-f rtl/dec/dec.f
-f rtl/sched/sched.f
dv/unit/sched/tb_issue_gen.sv
dv/unit/sched/tb_issue.sv

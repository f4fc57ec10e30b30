-f rtl/dec/dec.f
-f rtl/sched/sched.f
syn/units/gj_issue_unit.sv

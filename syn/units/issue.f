rtl/gj_pkg.sv
-f rtl/common/common.f
-f rtl/dec/dec.f
-f rtl/sched/sched.f
syn/units/gj_issue_unit.sv

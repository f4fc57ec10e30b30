[tasks]
small_share

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -G Small=1 -G FixShares=1 gj_pkg.sv gj_sched.sv gj_sched_props.sv --top gj_sched_props
prep -top gj_sched_props

[files]
rtl/gj_pkg.sv
rtl/sched/gj_sched.sv
dv/formal/gj_sched_props.sv

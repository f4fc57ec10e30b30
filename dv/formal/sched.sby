[tasks]
large_issue bmc
large_rd prove
small prove
large_cover cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
large_issue: read_slang -DSYNTHESIS -DFORMAL -G Small=0 -G Part=1 gj_pkg.sv gj_sched.sv gj_sched_props.sv --top gj_sched_props
large_rd: read_slang -DSYNTHESIS -DFORMAL -G Small=0 -G Part=2 gj_pkg.sv gj_sched.sv gj_sched_props.sv --top gj_sched_props
small: read_slang -DSYNTHESIS -DFORMAL -G Small=1 -G CheckShare=0 gj_pkg.sv gj_sched.sv gj_sched_props.sv --top gj_sched_props
large_cover: read_slang -DSYNTHESIS -DFORMAL -G Small=0 gj_pkg.sv gj_sched.sv gj_sched_props.sv --top gj_sched_props
prep -top gj_sched_props

[files]
rtl/gj_pkg.sv
rtl/sched/gj_sched.sv
dv/formal/gj_sched_props.sv

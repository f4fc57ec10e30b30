[tasks]
small prove
large prove
small_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
small: read_slang -DSYNTHESIS -DFORMAL -G Small=1 gj_pkg.sv gj_ctrl_pkg.sv gj_ctrl_thread.sv gj_ctrl_apb.sv gj_ctrl_events.sv gj_ctrl_sync.sv gj_ctrl_perf.sv gj_ctrl_debug.sv gj_ctrl.sv gj_ctrl_props.sv --top gj_ctrl_props
large: read_slang -DSYNTHESIS -DFORMAL -G Small=0 gj_pkg.sv gj_ctrl_pkg.sv gj_ctrl_thread.sv gj_ctrl_apb.sv gj_ctrl_events.sv gj_ctrl_sync.sv gj_ctrl_perf.sv gj_ctrl_debug.sv gj_ctrl.sv gj_ctrl_props.sv --top gj_ctrl_props
small_cover: read_slang -DSYNTHESIS -DFORMAL -G Small=1 gj_pkg.sv gj_ctrl_pkg.sv gj_ctrl_thread.sv gj_ctrl_apb.sv gj_ctrl_events.sv gj_ctrl_sync.sv gj_ctrl_perf.sv gj_ctrl_debug.sv gj_ctrl.sv gj_ctrl_props.sv --top gj_ctrl_props
prep -top gj_ctrl_props

[files]
rtl/gj_pkg.sv
rtl/ctrl/gj_ctrl_pkg.sv
rtl/ctrl/gj_ctrl_thread.sv
rtl/ctrl/gj_ctrl_apb.sv
rtl/ctrl/gj_ctrl_events.sv
rtl/ctrl/gj_ctrl_sync.sv
rtl/ctrl/gj_ctrl_perf.sv
rtl/ctrl/gj_ctrl_debug.sv
rtl/ctrl/gj_ctrl.sv
dv/formal/gj_ctrl_props.sv

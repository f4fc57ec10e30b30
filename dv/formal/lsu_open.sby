[tasks]
bound prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
bound: read_slang -DSYNTHESIS -DFORMAL gj_pkg_lsu.sv gj_ram_1rw.sv gj_lsu_perf_cut.sv gj_lsu_return.sv gj_lsu_agents.sv gj_lsu_banks.sv gj_lsu_queue.sv gj_lsu_queues.sv gj_lsu_order.sv gj_lsu_grant.sv gj_lsu_entries.sv gj_lsu.sv gj_lsu_props.sv --top gj_lsu_props -G Group=3
prep -top gj_lsu_props
async2sync
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
dv/formal/gj_pkg_lsu.sv
rtl/common/gj_ram_1rw.sv
dv/formal/gj_lsu_perf_cut.sv
rtl/lsu/gj_lsu_return.sv
rtl/lsu/gj_lsu_agents.sv
rtl/lsu/gj_lsu_banks.sv
rtl/lsu/gj_lsu_queue.sv
rtl/lsu/gj_lsu_queues.sv
rtl/lsu/gj_lsu_order.sv
rtl/lsu/gj_lsu_grant.sv
rtl/lsu/gj_lsu_entries.sv
rtl/lsu/gj_lsu.sv
dv/formal/gj_lsu_props.sv

[tasks]
progress bmc deep
queues bmc shallow
waits bmc deep
books bmc shallow
order bmc deep
cover cover

[options]
bmc: mode bmc
deep: depth 8
shallow: depth 7
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
books: read_slang -DSYNTHESIS -DFORMAL gj_pkg_lsu.sv gj_ram_1rw.sv gj_lsu_perf_cut.sv gj_lsu_return.sv gj_lsu_agents.sv gj_lsu_banks.sv gj_lsu_queue.sv gj_lsu_queues.sv gj_lsu_order.sv gj_lsu_grant.sv gj_lsu_entries.sv gj_lsu.sv gj_lsu_props.sv --top gj_lsu_props -G Group=1
queues: read_slang -DSYNTHESIS -DFORMAL gj_pkg_lsu.sv gj_ram_1rw.sv gj_lsu_perf_cut.sv gj_lsu_return.sv gj_lsu_agents.sv gj_lsu_banks.sv gj_lsu_queue.sv gj_lsu_queues.sv gj_lsu_order.sv gj_lsu_grant.sv gj_lsu_entries.sv gj_lsu.sv gj_lsu_props.sv --top gj_lsu_props -G Group=6
waits: read_slang -DSYNTHESIS -DFORMAL gj_pkg_lsu.sv gj_ram_1rw.sv gj_lsu_perf_cut.sv gj_lsu_return.sv gj_lsu_agents.sv gj_lsu_banks.sv gj_lsu_queue.sv gj_lsu_queues.sv gj_lsu_order.sv gj_lsu_grant.sv gj_lsu_entries.sv gj_lsu.sv gj_lsu_props.sv --top gj_lsu_props -G Group=4
order: read_slang -DSYNTHESIS -DFORMAL gj_pkg_lsu.sv gj_ram_1rw.sv gj_lsu_perf_cut.sv gj_lsu_return.sv gj_lsu_agents.sv gj_lsu_banks.sv gj_lsu_queue.sv gj_lsu_queues.sv gj_lsu_order.sv gj_lsu_grant.sv gj_lsu_entries.sv gj_lsu.sv gj_lsu_props.sv --top gj_lsu_props -G Group=2
progress: read_slang -DSYNTHESIS -DFORMAL gj_pkg_lsu.sv gj_ram_1rw.sv gj_lsu_perf_cut.sv gj_lsu_return.sv gj_lsu_agents.sv gj_lsu_banks.sv gj_lsu_queue.sv gj_lsu_queues.sv gj_lsu_order.sv gj_lsu_grant.sv gj_lsu_entries.sv gj_lsu.sv gj_lsu_props.sv --top gj_lsu_props -G Group=5
cover: read_slang -DSYNTHESIS -DFORMAL gj_pkg_lsu.sv gj_ram_1rw.sv gj_lsu_perf_cut.sv gj_lsu_return.sv gj_lsu_agents.sv gj_lsu_banks.sv gj_lsu_queue.sv gj_lsu_queues.sv gj_lsu_order.sv gj_lsu_grant.sv gj_lsu_entries.sv gj_lsu.sv gj_lsu_props.sv --top gj_lsu_props -G Group=0
prep -top gj_lsu_props
async2sync
flatten
cutpoint w:*u_entries.now_q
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

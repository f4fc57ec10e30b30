rtl/lsu/gj_lsu_perf.sv
rtl/lsu/gj_lsu_return.sv
rtl/lsu/gj_lsu_agents.sv
rtl/lsu/gj_lsu_banks.sv
rtl/lsu/gj_lsu_queue.sv
rtl/lsu/gj_lsu_order.sv
rtl/lsu/gj_lsu_grant.sv
rtl/lsu/gj_lsu_queues.sv
rtl/lsu/gj_lsu_entries.sv
rtl/lsu/gj_lsu.sv

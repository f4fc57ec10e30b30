rtl/lsu/gj_lsu_perf.sv
rtl/lsu/gj_lsu_return.sv
rtl/lsu/gj_lsu_agents.sv
rtl/lsu/gj_lsu_banks.sv
rtl/lsu/gj_lsu.sv

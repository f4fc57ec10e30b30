rtl/gj_pkg.sv
rtl/common/gj_ram_1rw.sv
-f rtl/lsu/lsu.f
dv/formal/gj_lsu_props.sv
dv/formal/tb_lsu_props.sv
dv/unit/lsu/tb_lsu.sv

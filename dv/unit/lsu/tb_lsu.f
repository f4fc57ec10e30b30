rtl/gj_pkg.sv
rtl/common/gj_ram_1rw.sv
rtl/lsu/gj_lsu_prot.sv
rtl/lsu/gj_lsu.sv
dv/unit/lsu/tb_lsu.sv

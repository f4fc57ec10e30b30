rtl/lsu/gj_lsu_prot.sv
rtl/lsu/gj_lsu.sv

+define+GJ_SVA
rtl/dec/gj_dec_sb.sv
dv/formal/gj_dec_sb_props.sv
dv/formal/tb_props_bench.sv
dv/formal/tb_dec_sb_props.sv

+define+GJ_SVA
rtl/common/gj_rr_arb.sv
dv/formal/gj_rr_arb_props.sv
dv/formal/tb_props_bench.sv
dv/formal/tb_rr_arb_props.sv

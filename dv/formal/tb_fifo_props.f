+define+GJ_SVA
rtl/common/gj_fifo.sv
dv/formal/gj_fifo_props.sv
dv/formal/tb_props_bench.sv
dv/formal/tb_fifo_props.sv

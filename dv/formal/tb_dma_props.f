+define+GJ_SVA
rtl/gj_pkg.sv
-f rtl/common/common.f
-f rtl/dma/dma.f
dv/formal/gj_dma_props.sv
dv/formal/tb_props_bench.sv
dv/formal/tb_dma_props.sv

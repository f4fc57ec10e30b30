+define+GJ_SVA
+define+GJ_DMA_READ_ERROR_BOUND
rtl/gj_pkg.sv
-f rtl/dma/dma.f
dv/formal/gj_dma_props.sv
dv/formal/tb_dma_props.sv

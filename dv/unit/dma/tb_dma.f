rtl/gj_pkg.sv
-f rtl/common/common.f
-f rtl/dma/dma.f
rtl/lsu/gj_lsu_agents.sv
dv/unit/dma/tb_gj_dma.sv
dv/unit/dma/tb_gj_dma_large.sv
dv/unit/dma/tb_gj_dma_small.sv

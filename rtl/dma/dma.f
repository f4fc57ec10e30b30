rtl/dma/gj_dma_extent.sv
rtl/dma/gj_dma_chan.sv
rtl/dma/gj_dma_prot.sv
rtl/dma/gj_dma_rx.sv
rtl/dma/gj_dma_tx.sv
rtl/dma/gj_dma.sv

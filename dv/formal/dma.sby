[tasks]
write_book prove
cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
write_book: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Group=2 gj_pkg.sv gj_dma_chan.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
cover: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Group=0 gj_pkg.sv gj_dma_chan.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
prep -top gj_dma_props

[files]
rtl/gj_pkg.sv
rtl/dma/gj_dma_chan.sv
rtl/dma/gj_dma_rx.sv
rtl/dma/gj_dma_tx.sv
rtl/dma/gj_dma.sv
dv/formal/gj_dma_props.sv

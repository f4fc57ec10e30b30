[tasks]
limits prove
read_book prove
idle prove
stop prove

[options]
mode prove

[engines]
abc pdr

[script]
limits: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Group=1 gj_pkg.sv gj_dma_chan.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
read_book: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Group=3 gj_pkg.sv gj_dma_chan.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
idle: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Group=4 gj_pkg.sv gj_dma_chan.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
stop: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Group=5 gj_pkg.sv gj_dma_chan.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
prep -top gj_dma_props

[files]
rtl/gj_pkg.sv
rtl/dma/gj_dma_chan.sv
rtl/dma/gj_dma_rx.sv
rtl/dma/gj_dma_tx.sv
rtl/dma/gj_dma.sv
dv/formal/gj_dma_props.sv

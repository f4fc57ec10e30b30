[tasks]
reads prove
limits prove
channels prove

[options]
prove: mode prove
prove: depth 1

[engines]
prove: smtbmc bitwuzla

[script]
reads: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=4 gj_pkg.sv gj_dma_chan.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
limits: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=5 gj_pkg.sv gj_dma_chan.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
channels: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=6 gj_pkg.sv gj_dma_chan.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
prep -top gj_dma_props
prove: cutpoint gj_dma_chan/w:local_end gj_dma_chan/w:cur_sys_q gj_dma_chan/w:row_sys_q gj_dma_chan/w:cur_local_q gj_dma_chan/w:row_local_q
prove: cutpoint gj_dma_rx/w:merge_mask gj_dma_rx/w:spill_mask
prove: cutpoint gj_dma_tx/w:full_o
prove: opt_clean

[files]
rtl/gj_pkg.sv
rtl/dma/gj_dma_chan.sv
rtl/dma/gj_dma_rx.sv
rtl/dma/gj_dma_tx.sv
rtl/dma/gj_dma.sv
dv/formal/gj_dma_props.sv

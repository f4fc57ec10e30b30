[tasks]
walker prove
writes prove
slots prove
read_books prove
read_links_low prove
read_links_high prove
read_places prove
limits prove
channels prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 18

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
walker: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=1 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
writes: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=2 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
slots: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=3 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
read_books: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=4 -G Part=1 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
read_links_low: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=4 -G Part=2 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
read_links_high: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=4 -G Part=3 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
read_places: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=4 -G Part=4 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
limits: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=5 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
channels: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 -G Proof=6 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
cover: read_slang -DSYNTHESIS -DFORMAL -G ActiveChannels=2 gj_pkg.sv gj_prefix_add.sv gj_dma_extent.sv gj_dma_chan.sv gj_dma_prot.sv gj_dma_rx.sv gj_dma_tx.sv gj_dma.sv gj_dma_props.sv --top gj_dma_props
prep -top gj_dma_props
prove: cutpoint gj_dma_chan/w:local_end gj_dma_chan/w:cur_sys_q gj_dma_chan/w:next_sys_q gj_dma_chan/w:cur_local_q gj_dma_chan/w:next_local_q
prove: cutpoint gj_dma_rx/w:merge_mask gj_dma_rx/w:spill_mask
prove: cutpoint gj_dma_tx/w:full_o
prove: opt_clean

[files]
rtl/gj_pkg.sv
rtl/common/gj_prefix_add.sv
rtl/dma/gj_dma_extent.sv
rtl/dma/gj_dma_chan.sv
rtl/dma/gj_dma_prot.sv
rtl/dma/gj_dma_rx.sv
rtl/dma/gj_dma_tx.sv
rtl/dma/gj_dma.sv
dv/formal/gj_dma_props.sv

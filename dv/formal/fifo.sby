[tasks]
depth3 prove
depth4 prove
depth4_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang -DSYNTHESIS -DFORMAL -G Depth=3 gj_fifo.sv gj_fifo_props.sv --top gj_fifo_props
depth4: read_slang -DSYNTHESIS -DFORMAL -G Depth=4 gj_fifo.sv gj_fifo_props.sv --top gj_fifo_props
depth4_cover: read_slang -DSYNTHESIS -DFORMAL -G Depth=4 gj_fifo.sv gj_fifo_props.sv --top gj_fifo_props
prep -top gj_fifo_props

[files]
rtl/common/gj_fifo.sv
dv/formal/gj_fifo_props.sv

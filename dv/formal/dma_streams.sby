[tasks]
bounds prove
bounds_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL gj_pkg.sv gj_lsu_agents.sv gj_dma_streams_props.sv --top gj_dma_streams_props
prep -top gj_dma_streams_props

[files]
rtl/gj_pkg.sv
rtl/lsu/gj_lsu_agents.sv
dv/formal/gj_dma_streams_props.sv

[tasks]
n3 prove
n4 prove
n5 prove
n4_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n3: read_slang -DSYNTHESIS -DFORMAL -G N=3 gj_rr_arb.sv gj_rr_arb_props.sv --top gj_rr_arb_props
n4: read_slang -DSYNTHESIS -DFORMAL -G N=4 gj_rr_arb.sv gj_rr_arb_props.sv --top gj_rr_arb_props
n5: read_slang -DSYNTHESIS -DFORMAL -G N=5 gj_rr_arb.sv gj_rr_arb_props.sv --top gj_rr_arb_props
n4_cover: read_slang -DSYNTHESIS -DFORMAL -G N=4 gj_rr_arb.sv gj_rr_arb_props.sv --top gj_rr_arb_props
prep -top gj_rr_arb_props

[files]
rtl/common/gj_rr_arb.sv
dv/formal/gj_rr_arb_props.sv

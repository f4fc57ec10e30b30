[tasks]
regs2 prove
regs2_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -G SbRegs=2 -G LoadRegs=1 gj_dec_sb.sv gj_dec_sb_props.sv --top gj_dec_sb_props
prep -top gj_dec_sb_props

[files]
rtl/dec/gj_dec_sb.sv
dv/formal/gj_dec_sb_props.sv

rtl/dec/gj_dec_op.sv
rtl/dec/gj_dec_sb.sv
rtl/dec/gj_dec.sv

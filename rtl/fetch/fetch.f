rtl/fetch/gj_fetch_align.sv
rtl/fetch/gj_fetch_loopbuf.sv
rtl/fetch/gj_fetch_thread.sv
rtl/fetch/gj_fetch.sv

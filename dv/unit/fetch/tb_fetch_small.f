rtl/gj_pkg.sv
rtl/common/gj_fifo.sv
rtl/common/gj_rr_arb.sv
rtl/common/gj_ram_1rw.sv
rtl/common/gj_ram_1r1w.sv
rtl/fetch/gj_fetch_align.sv
rtl/fetch/gj_fetch_loopbuf.sv
rtl/fetch/gj_fetch_thread.sv
rtl/fetch/gj_fetch.sv
dv/unit/fetch/tb_fetch.sv
dv/unit/fetch/tb_fetch_small.sv

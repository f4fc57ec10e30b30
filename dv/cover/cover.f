rtl/gj_pkg.sv
dv/cover/gj_cover_sched.sv
dv/cover/gj_cover_lsu.sv
dv/cover/gj_cover_thread.sv
dv/cover/gj_cover_ctrl.sv
dv/cover/gj_cover_fetch.sv
dv/cover/gj_cover_dma.sv
dv/cover/gj_cover_dma_chan.sv
dv/cover/gj_cover_host.sv
dv/cover/gj_cover_top.sv

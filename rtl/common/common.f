rtl/common/gj_rst_sync.sv
rtl/common/gj_fifo.sv
rtl/common/gj_rr_arb.sv
rtl/common/gj_prefix_add.sv
rtl/common/gj_ram_1rw.sv
rtl/common/gj_ram_1r1w.sv
rtl/common/gj_regfile.sv

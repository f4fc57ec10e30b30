rtl/gj_pkg.sv
dv/bfm/gj_axi_mem_bfm.sv
dv/bfm/gj_axi_host_bfm.sv
dv/bfm/gj_apb_bfm.sv
dv/bfm/gj_irq_bfm.sv
dv/tb/tb_bfm.sv

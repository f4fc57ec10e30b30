dv/tb/gj_asm_pkg.sv
dv/model/gj_ref_pkg.sv
dv/gen/gj_gen_pkg.sv
dv/tb/gj_tests_pkg.sv
dv/bfm/gj_axi_mem_bfm.sv
dv/bfm/gj_axi_host_bfm.sv
dv/bfm/gj_apb_bfm.sv
dv/bfm/gj_irq_bfm.sv
dv/gate/tb_gate.sv

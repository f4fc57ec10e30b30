-f rtl/gj_large.f
dv/tb/gj_asm_pkg.sv
dv/model/gj_ref_pkg.sv
dv/gen/gj_gen_pkg.sv
dv/tb/gj_tests_pkg.sv
dv/tb/gj_kernels_pkg.sv
dv/tb/gj_sys_tests_pkg.sv
dv/tb/gj_debug_tests_pkg.sv
dv/tb/gj_lsu_tests_pkg.sv
dv/tb/gj_regs_tests_pkg.sv
dv/tb/gj_cover_tests_pkg.sv
dv/tb/gj_verif_tests_pkg.sv
dv/tb/gj_fwd_tests_pkg.sv
dv/tb/gj_prot_tests_pkg.sv
dv/tb/gj_stream_tests_pkg.sv
dv/tb/gj_corner_tests_pkg.sv
dv/tb/gj_credit_tests_pkg.sv
dv/tb/gj_runctl_random_pkg.sv
dv/tb/gj_runctl_tests_pkg.sv
dv/tb/gj_queue_tests_pkg.sv
dv/tb/gj_dmabuf_tests_pkg.sv
dv/bfm/gj_axi_mem_bfm.sv
dv/bfm/gj_axi_host_bfm.sv
dv/bfm/gj_apb_bfm.sv
dv/bfm/gj_irq_bfm.sv
dv/tb/gj_trace_mon.sv
dv/tb/gj_lsu_mon.sv
dv/tb/gj_wait_mon.sv
dv/tb/gj_fwd_mon.sv
dv/tb/gj_credit_mon.sv
dv/tb/gj_queue_mon.sv
dv/tb/gj_pmem_mon.sv
dv/tb/tb_top.sv

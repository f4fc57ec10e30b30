rtl/gj_pkg.sv
-f rtl/host/host.f
dv/unit/host/tb_gj_host.sv
dv/unit/host/tb_gj_host_large.sv
dv/unit/host/tb_gj_host_small.sv

rtl/host/gj_host_skid.sv
rtl/host/gj_host.sv

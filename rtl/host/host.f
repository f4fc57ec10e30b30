rtl/host/gj_host.sv

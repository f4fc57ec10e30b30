rtl/vrf/gj_vrf.sv

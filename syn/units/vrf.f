rtl/gj_pkg.sv
-f rtl/vrf/vrf.f

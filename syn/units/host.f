rtl/gj_pkg.sv
-f rtl/common/common.f
-f rtl/host/host.f

rtl/gj_pkg.sv
-f rtl/common/common.f
-f rtl/fetch/fetch.f
-f rtl/dec/dec.f
-f rtl/sched/sched.f
-f rtl/scalar/scalar.f
-f rtl/agu/agu.f
-f rtl/vrf/vrf.f
-f rtl/vmac/vmac.f
-f rtl/valu/valu.f
-f rtl/lsu/lsu.f
-f rtl/dma/dma.f
-f rtl/host/host.f
-f rtl/ctrl/ctrl.f
rtl/gj_dsp.sv

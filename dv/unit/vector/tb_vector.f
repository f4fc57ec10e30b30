rtl/gj_pkg.sv
rtl/common/gj_prefix_add.sv
-f rtl/vrf/vrf.f
-f rtl/vmac/vmac.f
-f rtl/valu/valu.f
dv/unit/vector/tb_vector_dut.sv
dv/unit/vector/tb_vector.sv

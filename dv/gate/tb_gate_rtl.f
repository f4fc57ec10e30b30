-f rtl/gj_small.f
-f dv/gate/tb_gate.f

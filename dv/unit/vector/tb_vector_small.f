+define+GJ_SMALL
-f dv/unit/vector/tb_vector.f

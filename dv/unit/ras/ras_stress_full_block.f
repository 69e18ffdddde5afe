-GBLOCK_SHIFT=28
-f dv/unit/ras/ras_stress.f

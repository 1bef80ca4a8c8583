+define+VQ_RAM_MACROS
-f dv/unit/ram/ram.f

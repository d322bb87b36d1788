+define+PBR_RAM_MACROS
-f syn/macro_models.f
-f dv/tb/top.f

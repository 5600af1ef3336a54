+define+TB_AUTH_PIN_RESET
-f dv/tb/files.f

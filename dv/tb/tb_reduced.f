+define+CPR_REDUCED
-f dv/tb/tb.f

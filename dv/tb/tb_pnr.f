-f rtl/pnr.f
-f dv/tb/tb.f

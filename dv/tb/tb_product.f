-f rtl/product.f
-f dv/tb/tb.f

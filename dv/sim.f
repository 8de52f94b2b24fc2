-f rtl/lsbf.f
-f dv/macros/macros.f

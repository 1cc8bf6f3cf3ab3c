-GBUILD=1
-f rtl/flt_toe.f

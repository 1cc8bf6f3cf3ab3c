-GBUILD=0
-f rtl/flt_toe.f

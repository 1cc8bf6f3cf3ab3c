rtl/lookup/flt_lookup_pkg.sv
rtl/lookup/flt_lookup_hash.sv
rtl/lookup/flt_lookup_cache.sv
rtl/lookup/flt_lookup_engine.sv
rtl/lookup/flt_lookup.sv

+incdir+rtl/include
rtl/prf/hsl_prf_counter.v
rtl/prf/hsl_prf.v

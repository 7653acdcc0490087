+incdir+rtl/include
rtl/pea/hsl_pea_pe.v
rtl/pea/hsl_pea_array.v

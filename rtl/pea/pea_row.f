rtl/pea/hsl_pea_row_sbuf.v
rtl/pea/hsl_pea_row.v
rtl/pea/hsl_pea_merge.v

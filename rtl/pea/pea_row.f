rtl/pea/hsl_pea_row_sbuf.v
rtl/pea/hsl_pea_row_ext.v
rtl/pea/hsl_pea_row_dir.v
rtl/pea/hsl_pea_row_extent.v
rtl/pea/hsl_pea_row_fetch.v
rtl/pea/hsl_pea_row_pick.v
rtl/pea/hsl_pea_row_word.v
rtl/pea/hsl_pea_row.v
rtl/pea/hsl_pea_merge.v

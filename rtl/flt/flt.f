+incdir+rtl/include
rtl/common/hsl_arb_age.v
rtl/common/hsl_carry_select.v
rtl/common/hsl_fifo.v
rtl/common/hsl_skid.v
rtl/common/hsl_ram_1p.v
rtl/common/hsl_ram_1r1w.v
rtl/flt/hsl_flt_port.v
rtl/flt/hsl_flt_lc.v
rtl/flt/hsl_flt_edit_fold.v
rtl/flt/hsl_flt_edit.v
rtl/flt/hsl_flt_gc.v
rtl/flt/hsl_flt_mapq.v
rtl/flt/hsl_flt_runs.v
rtl/flt/hsl_flt_links.v
rtl/flt/hsl_flt_align_chains.v
rtl/flt/hsl_flt_align_items.v
rtl/flt/hsl_flt_align.v
rtl/flt/hsl_flt_wb.v
rtl/flt/hsl_flt.v

+incdir+rtl/include
+incdir+dv/unit/flt
-f rtl/models.f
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
dv/checkers/hsl_arb_age_chk.sv
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_skid_chk.sv
dv/checkers/hsl_ram_1p_chk.sv
dv/checkers/hsl_ram_1r1w_chk.sv
dv/checkers/hsl_flt_chk.sv
dv/checkers/hsl_flt_links_chk.sv
dv/checkers/hsl_flt_align_chains_chk.sv
dv/checkers/hsl_flt_align_items_chk.sv
dv/model/hsl_model_pkg.sv
dv/unit/flt/tb_hsl_flt_pkg.sv
dv/unit/flt/tb_hsl_flt.sv

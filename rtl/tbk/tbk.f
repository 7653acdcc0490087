rtl/tbk/hsl_tbk_runs.v
rtl/tbk/hsl_tbk_store.v
rtl/tbk/hsl_tbk_issue.v
rtl/tbk/hsl_tbk_pick.v
rtl/tbk/hsl_tbk_ovf.v
rtl/tbk/hsl_tbk_walk.v
rtl/tbk/hsl_tbk_merge.v
rtl/tbk/hsl_tbk.v

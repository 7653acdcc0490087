rtl/tbk/hsl_tbk_runs.v
rtl/tbk/hsl_tbk.v

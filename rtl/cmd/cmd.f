+incdir+rtl/include
rtl/common/hsl_carry_select.v
rtl/glb/hsl_glb_map.v
rtl/cmd/hsl_cmd_regs.v
rtl/cmd/hsl_cmd_fetch.v
rtl/cmd/hsl_cmd_jobs.v
rtl/cmd/hsl_cmd.v

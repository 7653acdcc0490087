+incdir+rtl/include
rtl/glb/hsl_glb_map.v
rtl/glb/hsl_glb_group.v
rtl/glb/hsl_glb.v

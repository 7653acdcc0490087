+incdir+rtl/include
rtl/glb/hsl_glb_map.v
dv/unit/glb/tb_hsl_glb_map.sv

+incdir+rtl/include
+incdir+dv/unit/pea_chain
-f rtl/pea/pea_array.f
dv/unit/pea_group/tb_pea_group.sv

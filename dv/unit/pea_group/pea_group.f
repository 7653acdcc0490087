+incdir+rtl/include
+incdir+dv/unit/pea_chain
-f rtl/pea/pea_array.f
dv/unit/common/hsl_unit_pkg.sv
dv/unit/pea_group/tb_pea_group.sv

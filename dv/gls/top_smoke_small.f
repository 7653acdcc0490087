-f rtl/models.f
+incdir+rtl/include
+incdir+dv/tb
dv/model/hsl_model_pkg.sv
dv/tb/hsl_tb_if.sv
dv/tb/hsl_tb_pkg.sv
dv/tb/hsl_axi_chk.sv
dv/tb/hsl_tb_cover.sv
dv/tb/hsl_tb_mode_probe.sv
dv/tb/hsl_tb_phase_probe.sv
dv/tb/hsl_tb_tbk_probe.sv
dv/tb/hsl_tb_prf_probe.sv
dv/tb/hsl_tb_lc_probe.sv
dv/tb/hsl_tb_row_probe.sv
dv/tb/hsl_tb_flt_probe.sv
dv/tb/hsl_tb_sched_probe.sv
dv/tb/hsl_tb_tile_probe.sv
dv/tb/hsl_tb_glb_wait_probe.sv
dv/tb/tb_top.sv
dv/tests/top/hsl_top_tests_pkg.sv
dv/tests/top/hsl_top_counter_pkg.sv
dv/tests/top/hsl_top_path_tests_pkg.sv
dv/tests/top/hsl_top_error_tests_pkg.sv
dv/tests/top/hsl_top_item_tests_pkg.sv
dv/tests/top/hsl_top_buffer_tests_pkg.sv
dv/tests/top/hsl_top_review_tests_pkg.sv
dv/tests/top/top_tests.sv

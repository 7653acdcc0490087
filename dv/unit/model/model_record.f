dv/model/hsl_model_pkg.sv
dv/unit/model/hsl_model_test_pkg.sv
dv/unit/model/tb_model_record.sv

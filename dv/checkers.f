dv/checkers/hsl_arb_age_chk.sv
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_ram_1p_chk.sv
dv/checkers/hsl_ram_1r1w_chk.sv
dv/checkers/hsl_rst_sync_chk.sv
dv/checkers/hsl_skid_chk.sv

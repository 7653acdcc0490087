-f rtl/hsl_large.f
-f rtl/models.f
-f rtl/seq/seq.f
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_skid_chk.sv
dv/checkers/hsl_seq_chk.sv
dv/checkers/hsl_seq_sched_chk.sv
dv/checkers/hsl_seq_feed_lane_chk.sv
dv/checkers/hsl_seq_order_chk.sv
dv/unit/seq/tb_hsl_seq.sv

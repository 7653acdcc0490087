+incdir+rtl/include
-f rtl/models.f
rtl/common/hsl_ram_1r1w.v
rtl/common/hsl_fifo.v
rtl/glb/hsl_glb_map.v
rtl/seq/hsl_seq_feed_lane.v
rtl/seq/hsl_seq_feed.v
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_seq_feed_lane_chk.sv
dv/unit/seq/tb_hsl_seq_feed.sv

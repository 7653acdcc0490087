+incdir+rtl/include
rtl/glb/hsl_glb_map.v
rtl/seq/hsl_seq_jobs.v
rtl/seq/hsl_seq_load.v
rtl/seq/hsl_seq_topo.v
rtl/seq/hsl_seq_exec.v
rtl/seq/hsl_seq_sched.v
rtl/seq/hsl_seq_feed_lane.v
rtl/seq/hsl_seq_feed.v
rtl/seq/hsl_seq.v

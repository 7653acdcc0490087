dv/checkers/hsl_arb_age_chk.sv
dv/checkers/hsl_cmd_chk.sv
dv/checkers/hsl_dma_chk.sv
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_flt_chk.sv
dv/checkers/hsl_flt_links_chk.sv
dv/checkers/hsl_flt_align_chains_chk.sv
dv/checkers/hsl_flt_align_items_chk.sv
dv/checkers/hsl_glb_chk.sv
dv/checkers/hsl_gpf_chk.sv
dv/checkers/hsl_pea_chain_chk.sv
dv/checkers/hsl_pea_chk.sv
dv/checkers/hsl_pea_owner_chk.sv
dv/checkers/hsl_prf_chk.sv
dv/checkers/hsl_ram_1p_chk.sv
dv/checkers/hsl_ram_1r1w_chk.sv
dv/checkers/hsl_rmq_chk.sv
dv/checkers/hsl_rst_sync_chk.sv
dv/checkers/hsl_seq_chk.sv
dv/checkers/hsl_seq_sched_chk.sv
dv/checkers/hsl_skid_chk.sv
dv/checkers/hsl_spad_chk.sv
dv/checkers/hsl_tbk_chk.sv
dv/checkers/hsl_tbk_walk_chk.sv
dv/checkers/hsl_seq_feed_lane_chk.sv
dv/checkers/hsl_seq_order_chk.sv
dv/checkers/hsl_pea_row_sbuf_chk.sv
dv/checkers/hsl_pea_row_ext_chk.sv
dv/checkers/hsl_top_chk.sv

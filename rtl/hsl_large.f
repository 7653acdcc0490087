+incdir+rtl/include
rtl/common/hsl_arb_age.v
rtl/common/hsl_carry_select.v
rtl/common/hsl_fifo.v
rtl/common/hsl_ram_1p.v
rtl/common/hsl_ram_1r1w.v
rtl/common/hsl_rst_sync.v
rtl/common/hsl_skid.v
rtl/cmd/hsl_cmd.v
rtl/cmd/hsl_cmd_fetch.v
rtl/cmd/hsl_cmd_jobs.v
rtl/cmd/hsl_cmd_regs.v
rtl/dma/hsl_dma.v
rtl/dma/hsl_dma_rd.v
rtl/dma/hsl_dma_split.v
rtl/dma/hsl_dma_wr.v
rtl/glb/hsl_glb_group.v
rtl/glb/hsl_glb.v
rtl/glb/hsl_glb_map.v
rtl/seq/hsl_seq.v
rtl/seq/hsl_seq_exec.v
rtl/seq/hsl_seq_feed.v
rtl/seq/hsl_seq_feed_lane.v
rtl/seq/hsl_seq_jobs.v
rtl/seq/hsl_seq_load.v
rtl/seq/hsl_seq_sched.v
rtl/seq/hsl_seq_topo.v
rtl/rmq/hsl_rmq.v
rtl/pea/hsl_pea.v
rtl/pea/hsl_pea_array.v
rtl/pea/hsl_pea_chain.v
rtl/pea/hsl_pea_chain_acs.v
rtl/pea/hsl_pea_chain_far.v
rtl/pea/hsl_pea_chain_feed.v
rtl/pea/hsl_pea_chain_out.v
rtl/pea/hsl_pea_chain_fold.v
rtl/pea/hsl_pea_chain_ctrl.v
rtl/pea/hsl_pea_chain_rescan.v
rtl/pea/hsl_pea_chain_range.v
rtl/pea/hsl_pea_chain_tree.v
rtl/pea/hsl_pea_merge.v
rtl/pea/hsl_pea_pe.v
rtl/pea/hsl_pea_row_ext.v
rtl/pea/hsl_pea_row_dir.v
rtl/pea/hsl_pea_row_extent.v
rtl/pea/hsl_pea_row_fetch.v
rtl/pea/hsl_pea_row_pick.v
rtl/pea/hsl_pea_row_word.v
rtl/pea/hsl_pea_row.v
rtl/pea/hsl_pea_row_sbuf.v
rtl/spad/hsl_spad.v
rtl/spad/hsl_spad_ring.v
rtl/spad/hsl_spad_slice.v
rtl/spad/hsl_spad_net.v
rtl/gpf/hsl_gpf.v
rtl/gpf/hsl_gpf_bubble.v
rtl/gpf/hsl_gpf_cache.v
rtl/gpf/hsl_gpf_dist.v
rtl/gpf/hsl_gpf_heap.v
rtl/gpf/hsl_gpf_limit.v
rtl/gpf/hsl_gpf_port.v
rtl/gpf/hsl_gpf_rec.v
rtl/gpf/hsl_gpf_relax.v
rtl/gpf/hsl_gpf_search.v
rtl/gpf/hsl_gpf_walk.v
rtl/tbk/hsl_tbk.v
rtl/tbk/hsl_tbk_runs.v
rtl/tbk/hsl_tbk_store.v
rtl/tbk/hsl_tbk_issue.v
rtl/tbk/hsl_tbk_pick.v
rtl/tbk/hsl_tbk_ovf.v
rtl/tbk/hsl_tbk_walk.v
rtl/tbk/hsl_tbk_merge.v
rtl/flt/hsl_flt.v
rtl/flt/hsl_flt_align.v
rtl/flt/hsl_flt_links.v
rtl/flt/hsl_flt_align_chains.v
rtl/flt/hsl_flt_align_items.v
rtl/flt/hsl_flt_edit_fold.v
rtl/flt/hsl_flt_edit.v
rtl/flt/hsl_flt_gc.v
rtl/flt/hsl_flt_lc.v
rtl/flt/hsl_flt_mapq.v
rtl/flt/hsl_flt_port.v
rtl/flt/hsl_flt_runs.v
rtl/flt/hsl_flt_wb.v
rtl/prf/hsl_prf.v
rtl/prf/hsl_prf_counter.v
rtl/top/hsl_top.v
rtl/top/hsl_top_large.v

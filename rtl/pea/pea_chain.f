+incdir+rtl/include
rtl/pea/hsl_pea_chain_acs.v
rtl/pea/hsl_pea_chain_tree.v
rtl/pea/hsl_pea_chain_far.v
rtl/pea/hsl_pea_chain_range.v
rtl/pea/hsl_pea_chain_feed.v
rtl/pea/hsl_pea_chain_out.v
rtl/pea/hsl_pea_chain_fold.v
rtl/pea/hsl_pea_chain_ctrl.v
rtl/pea/hsl_pea_chain_rescan.v
rtl/pea/hsl_pea_chain.v

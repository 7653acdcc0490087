`verilator_config

// Keep the array's PEs, the rows and the repeated wrappers as classes of their
// own. Flattened into their parents they made about 100 MB of C++ for the
// small build, most of it copies of the same rows.
no_inline -module "hsl_pea_pe"
no_inline -module "hsl_pea_row"
no_inline -module "hsl_pea_row_*"
no_inline -module "hsl_ram_1p"
no_inline -module "hsl_ram_1r1w"
no_inline -module "hsl_fifo"
no_inline -module "hsl_skid"
no_inline -module "hsl_arb_age"
no_inline -module "hsl_glb_map"
no_inline -module "hsl_pea_chain_acs"
no_inline -module "hsl_spad_ring"
no_inline -module "hsl_prf_counter"
no_inline -module "hsl_seq_feed_lane"
no_inline -module "hsl_tbk_walk"

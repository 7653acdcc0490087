# Supply grid of a run that places hardened blocks beside cells and memory macros.

# NETS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# CELL ROWS
# The M6 straps run across the blocks, which keep M6 free, and the M5 stripes
# stop at their edges.
define_pdn_grid -name {top} -voltage_domains {CORE}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} -offset {1.504}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# HARDENED BLOCKS
# Their supply pins are the M5 stripes and ring of their own grid.
set block_masters $::env(PNR_BLOCK_MODULES)
define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $block_masters \
  -halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
add_pdn_connect -grid {blocks} -layers {M5 M6}

# MEMORY MACROS
# The supply pins of the SRAM and register-file macros are on M4. A grid that
# no instance takes is not created, so these are defined only where the run
# places such macros itself.
set memory_macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [lsearch -exact $block_masters [$master getName]] < 0} {
    incr memory_macros
  }
}
if {$memory_macros > 0} {
  define_pdn_grid -name {macro_upright} -voltage_domains {CORE} -macro \
    -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_connect -grid {macro_upright} -layers {M4 M5}
  define_pdn_grid -name {macro_turned} -voltage_domains {CORE} -macro \
    -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_connect -grid {macro_turned} -layers {M4 M5}
}

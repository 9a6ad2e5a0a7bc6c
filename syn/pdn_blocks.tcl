# Power grid of a top with hard blocks and RAM macros

source $::env(SCRIPTS_DIR)/util.tcl

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Build the core grid with a ring
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} \
  -offset {0.300} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} \
  -offset {0.513} -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# A block with hard blocks of its own brings its grid out on M6, so its
# parent adds M7 stripes and lands them there
set block_layers {M5 M6}
if { [env_var_equals RTM_BLOCK_GRID M6] } {
  add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {5.4} \
    -offset {0.513} -extend_to_core_ring
  add_pdn_connect -grid {top} -layers {M6 M7}
  set block_layers {M6 M7}
}

# Sort the macros by the layer of their supply pins. The platform RAMs have
# them on M4, a hard block of this flow on its M5 or M6 grid.
set ram_cells {}
set block_cells {}
foreach macro [find_macros] {
  set name [[$macro getMaster] getName]
  if { [string match fake* $name] } {
    dict set ram_cells $name 1
  } else {
    dict set block_cells $name 1
  }
}

set halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
if { [dict size $block_cells] > 0 } {
  define_pdn_grid -macro -cells [dict keys $block_cells] -halo "$halo $halo" \
    -voltage_domains {CORE} -name {block_grid}
  add_pdn_connect -grid {block_grid} -layers $block_layers
}
if { [dict size $ram_cells] > 0 } {
  define_pdn_grid -macro -cells [dict keys $ram_cells] -halo "$halo $halo" \
    -voltage_domains {CORE} -name {ram_grid}
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}

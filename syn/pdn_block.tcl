# Power grid of a hard block

source $::env(SCRIPTS_DIR)/util.tcl

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Stop the grid at M5 and bring it out there, so that the parent's M6
# stripes land on it over the whole block
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M5}
add_pdn_ring -grid {top} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} -core_offset {0.084}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} -offset {1.5} \
  -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M4 M5}

# Connect the RAM macros, whose supply pins are on M4
set ram_cells {}
foreach macro [find_macros] {
  dict set ram_cells [[$macro getMaster] getName] 1
}
if { [dict size $ram_cells] > 0 } {
  set halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
  define_pdn_grid -macro -cells [dict keys $ram_cells] -halo "$halo $halo" \
    -voltage_domains {CORE} -name {ram_grid}
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}

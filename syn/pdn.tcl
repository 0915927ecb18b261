# Power grid of the ASAP7 flow for Itasca-ESW: the platform's M1-M2-M5-M6 strategy, with a macro
# grid that carries its own M5 stripes over every memory macro. The platform's macro grid only
# connects the macro's M4 rails to the core's M5 stripes, which run at a 5.4 um pitch: a macro
# narrower than that pitch (fakeram_64x20 is 5.32 um wide) can sit between two stripes and get
# no power connection (PSM-0069). Stripes at a 1.08 um pitch over each macro cross every macro's
# M4 rails at least four times; they connect up to the core's M6 stripes (5.4 um pitch, so at
# least two cross every macro of 11 um or more in height).
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard-cell grid (as the platform's).
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Macro grids: own M5 stripes over each macro, M4 rails to M5, M5 to the core's M6.
foreach {grid orients} {
  CORE_macro_grid_1 {R0 R180 MX MY}
  CORE_macro_grid_2 {R90 R270 MXR90 MYR90}
} {
  define_pdn_grid -name $grid -voltage_domains {CORE} -macro -orient $orients \
    -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_stripe -grid $grid -layer {M5} -width {0.12} -spacing {0.072} -pitch {1.08} \
    -offset {0.300}
  add_pdn_connect -grid $grid -layers {M4 M5}
  add_pdn_connect -grid $grid -layers {M5 M6}
}

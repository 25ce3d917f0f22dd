# =============================================================================
# btp_pdn.tcl : platform power grid with M5 straps over macros
# =============================================================================

source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# A 512x8 macro is 4.18 um wide, narrower than the 5.4 um pitch of the core M5
# straps, so some placements get no strap of one net and pdngen stops
# (PDN-0233). Straps at half the pitch over every macro always cross it.
foreach grid {CORE_macro_grid_1 CORE_macro_grid_2} {
  add_pdn_stripe -grid $grid -layer M5 -width 0.12 -spacing 0.072 -pitch 2.7 -offset 1.65
  add_pdn_connect -grid $grid -layers {M5 M6}
}

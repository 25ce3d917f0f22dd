# =============================================================================
# btp_elab.ys : structural checks after elaboration
# =============================================================================

hierarchy -check -top btp_top
proc

# Latches are expected only in the clock-gate and lockup-latch wrappers
select -assert-none btp_clock_gate* btp_lockup_latch* %u %n t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u %i

flatten
opt_clean
check -assert

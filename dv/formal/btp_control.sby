# =============================================================================
# btp_control.sby : APB completions and timer re-lock
# =============================================================================

[tasks]
apb
apb_restart
relock

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
apb: read_slang --dir-prefix ../src/ -f ../src/rtl/btp_small.f ../src/btp_apb_formal.sv --top btp_apb_formal
apb_restart: read_slang -D BTP_APB_RESTART --dir-prefix ../src/ -f ../src/rtl/btp_small.f ../src/btp_apb_formal.sv --top btp_apb_formal
relock: read_slang --dir-prefix ../src/ -f ../src/rtl/btp_small.f ../src/btp_timer_formal.sv --top btp_timer_formal
apb: prep -top btp_apb_formal
apb_restart: prep -top btp_apb_formal
relock: prep -top btp_timer_formal
flatten
opt_clean
select -assert-none t:$dlatch

[files]
rtl ../../rtl
btp_apb_formal.sv
btp_timer_formal.sv

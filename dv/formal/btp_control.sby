# =============================================================================
# btp_control.sby : APB completions, response times and timer re-lock
# =============================================================================

[tasks]
apb
apb_restart
relock
response
response_cut
test_memory
test_memory_restart

[options]
mode prove
timeout 600
test_memory: multiclock on
test_memory_restart: multiclock on

[engines]
apb: abc pdr
apb_restart: abc pdr
relock: abc pdr
response: abc --keep-going pdr
response_cut: abc pdr
test_memory: abc pdr
test_memory_restart: abc pdr

[script]
apb: read_slang --dir-prefix ../src/ -f ../src/rtl/btp_small.f ../src/btp_apb_formal.sv --top btp_apb_formal
apb_restart: read_slang -D BTP_APB_RESTART --dir-prefix ../src/ -f ../src/rtl/btp_small.f ../src/btp_apb_formal.sv --top btp_apb_formal
relock: read_slang --dir-prefix ../src/ -f ../src/rtl/btp_small.f ../src/btp_timer_formal.sv --top btp_timer_formal
response: read_slang --dir-prefix ../src/ -D BTP_FORMAL_RESPONSE -f ../src/rtl/btp_small.f ../src/btp_apb_formal.sv --top btp_apb_formal
response_cut: read_slang --dir-prefix ../src/ -D BTP_FORMAL_RESPONSE -D BTP_FORMAL_AFTER_CUT -f ../src/rtl/btp_small.f ../src/btp_apb_formal.sv --top btp_apb_formal
test_memory: read_slang --dir-prefix ../src/ -D BTP_FORMAL_RESPONSE -D BTP_FORMAL_TEST_MEMORY -f ../src/rtl/btp_small.f ../src/btp_apb_formal.sv --top btp_apb_formal
test_memory_restart: read_slang --dir-prefix ../src/ -D BTP_APB_RESTART -D BTP_FORMAL_RESPONSE -D BTP_FORMAL_TEST_MEMORY -f ../src/rtl/btp_small.f ../src/btp_apb_formal.sv --top btp_apb_formal
apb: prep -top btp_apb_formal
apb_restart: prep -top btp_apb_formal
response: prep -top btp_apb_formal
response_cut: prep -top btp_apb_formal
test_memory: prep -top btp_apb_formal
test_memory_restart: prep -top btp_apb_formal
relock: prep -top btp_timer_formal
flatten
opt_clean
apb: select -assert-none t:$dlatch
apb_restart: select -assert-none t:$dlatch
relock: select -assert-none t:$dlatch
response: select -assert-none t:$dlatch
response_cut: select -assert-none t:$dlatch

[files]
rtl ../../rtl
btp_apb_formal.sv
btp_timer_formal.sv

# =============================================================================
# btp_framer.sby : energy-store reuse and raw slots sent
# =============================================================================

[tasks]
store
slots

[options]
mode prove
timeout 600
store: depth 36

[engines]
store: smtbmc yices
slots: abc pdr

[script]
store: read_slang --dir-prefix ../src/ -D BTP_FORMAL_STORE -f ../src/rtl/btp_small.f ../src/btp_framer_formal.sv --top btp_framer_formal
slots: read_slang --dir-prefix ../src/ -D BTP_FORMAL_SLOTS -f ../src/rtl/btp_small.f ../src/btp_framer_formal.sv --top btp_framer_formal
prep -top btp_framer_formal
flatten
slots: select -assert-count 3 w:dut.read_energy w:dut.read_saturated w:dut.read_warmup
slots: cutpoint w:dut.read_energy w:dut.read_saturated w:dut.read_warmup
# Lane data registers behind clock gates, which no slot property reads
slots: cutpoint w:dut.raw_slot_q w:dut.const_q w:dut.g_lane*u_prbs.state_q
store: select -assert-count 1 w:energies.channel
store: cutpoint w:energies.channel
opt_clean
select -assert-none t:$dlatch

[files]
rtl ../../rtl
btp_framer_formal.sv

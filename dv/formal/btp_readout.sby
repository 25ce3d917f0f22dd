# =============================================================================
# btp_readout.sby : readout order, ownership, copy bound and slot supply
# =============================================================================

[tasks]
copy
bound
drain
order
supply
full

[options]
~full: mode prove
full: mode cover
timeout 600
bound: depth 16
drain: depth 12
order: depth 12
supply: depth 24
full: depth 100

[engines]
copy: abc pdr
bound: smtbmc yices
drain: smtbmc yices
order: smtbmc yices
supply: smtbmc yices
full: smtbmc yices

[script]
copy: read_slang --dir-prefix ../src/ -D BTP_FORMAL_COPY -D BTP_FORMAL_COPY_SIDE -f ../src/rtl/btp_small.f ../src/btp_readout_formal.sv --top btp_readout_formal
bound: read_slang --dir-prefix ../src/ -D BTP_FORMAL_BOUND -D BTP_FORMAL_COPY_SIDE -D BTP_FORMAL_NO_RESYNC -f ../src/rtl/btp_small.f ../src/btp_readout_formal.sv --top btp_readout_formal
drain: read_slang --dir-prefix ../src/ -D BTP_FORMAL_DRAIN -D BTP_FORMAL_LEMMAS -D BTP_FORMAL_DRAIN_SIDE -D BTP_FORMAL_FREE_PHASE -f ../src/rtl/btp_small.f ../src/btp_readout_formal.sv --top btp_readout_formal
order: read_slang --dir-prefix ../src/ -D BTP_FORMAL_ORDER -D BTP_FORMAL_LEMMAS -D BTP_FORMAL_DRAIN_SIDE -D BTP_FORMAL_FREE_PHASE -f ../src/rtl/btp_small.f ../src/btp_readout_formal.sv --top btp_readout_formal
full: read_slang --dir-prefix ../src/ -D BTP_FORMAL_SUPPLY -D BTP_FORMAL_FULL -D BTP_FORMAL_DRAIN_SIDE -f ../src/rtl/btp_small.f ../src/btp_readout_formal.sv --top btp_readout_formal
supply: read_slang --dir-prefix ../src/ -D BTP_FORMAL_SUPPLY -D BTP_FORMAL_DRAIN_SIDE -f ../src/rtl/btp_small.f ../src/btp_readout_formal.sv --top btp_readout_formal
prep -top btp_readout_formal
flatten
select -assert-count 1 w:dut.u_packer.data_slot
cutpoint w:dut.u_packer.data_slot
copy: cutpoint w:dut.u_copy.head_wait w:dut.u_copy.word_recorded
copy: cutpoint w:dut.taken_first w:dut.taken_last
bound: cutpoint w:dut.u_copy.head_wait w:dut.u_copy.word_recorded
bound: cutpoint w:dut.taken_first w:dut.taken_last
drain: cutpoint w:dut.copied_ptr
order: cutpoint w:dut.copied_ptr
supply: cutpoint w:dut.copied_ptr
full: cutpoint w:dut.copied_ptr
opt_clean
select -assert-none t:$dlatch

[files]
rtl ../../rtl
btp_readout_formal.sv

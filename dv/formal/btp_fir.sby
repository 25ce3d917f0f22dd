# =============================================================================
# btp_fir.sby : FIR schedule service and operand isolation
# =============================================================================

[tasks]
served
isolation

[options]
mode prove
timeout 600
multiclock on

[engines]
abc pdr

[script]
served: read_slang --dir-prefix ../src/ -D BTP_FORMAL_SERVED -f ../src/rtl/btp_small.f ../src/btp_fir_formal.sv --top btp_fir_formal
isolation: read_slang --dir-prefix ../src/ -D BTP_FORMAL_ISOLATION -f ../src/rtl/btp_small.f ../src/btp_fir_formal.sv --top btp_fir_formal
prep -top btp_fir_formal
flatten
cutpoint w:dut.u_feed.window_sample w:dut.u_feed.window_sat
opt_clean

[files]
rtl ../../rtl
btp_fir_formal.sv

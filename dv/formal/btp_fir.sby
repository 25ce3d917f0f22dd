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
hierarchy -top btp_fir_formal
proc

# Sample windows cut
# The cut comes before prep, because prep removes the windows of the served
# task, which no property reads, and a cut that selects nothing must fail.
select -assert-count 2 w:dut.u_feed.window_sample w:dut.u_feed.window_sat
cutpoint w:dut.u_feed.window_sample w:dut.u_feed.window_sat
prep -top btp_fir_formal
select -assert-none c:*.u_window.*

[files]
rtl ../../rtl
btp_fir_formal.sv

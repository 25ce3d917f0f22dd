dv/fir_tb/btp_fir_tb.sv

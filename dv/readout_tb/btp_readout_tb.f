dv/readout_tb/btp_readout_tb.sv

rtl/sva/btp_control_checker.sv
rtl/sva/btp_fir_checker.sv
rtl/sva/btp_framer_checker.sv
rtl/sva/btp_history_checker.sv
rtl/sva/btp_ingress_checker.sv
rtl/sva/btp_peak_checker.sv
rtl/sva/btp_readout_checker.sv
rtl/sva/btp_top_checker.sv

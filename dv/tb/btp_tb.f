+incdir+dv/tests/cases
dv/tb/btp_tb_pkg.sv
dv/model/btp_raw_model.sv
dv/model/btp_ref_pkg.sv
dv/tb/btp_apb_bfm.sv
dv/tb/btp_adc_bfm.sv
dv/tb/btp_cmd_bfm.sv
dv/tb/btp_lane_monitor.sv
dv/tb/btp_event_monitor.sv
dv/tb/btp_cover.sv
dv/tb/btp_port_recorder.sv
dv/tb/btp_tb.sv

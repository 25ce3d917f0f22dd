`verilator_config
// ============================================================================
// btp_coverage.vlt : code coverage limited to the RTL and the cover points
// ============================================================================

coverage_off -file "*rtl/sva/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/tb/btp_tb*"
coverage_off -file "*dv/tb/btp_*_bfm.sv"
coverage_off -file "*dv/tb/btp_*_monitor.sv"
coverage_off -file "*dv/fir_tb/*"
coverage_off -file "*dv/readout_tb/*"

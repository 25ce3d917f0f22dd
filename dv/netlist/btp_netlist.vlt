// =============================================================================
// btp_netlist.vlt : Verilator options of the gate-level build
// =============================================================================

`verilator_config

// Only the netlist goes into the activity file. Cell and macro ports must stay
// traced, because OpenSTA annotates instance pins, not nets.
tracing_off -file "*dv/tb/*"
tracing_off -file "*dv/model/*"
tracing_off -file "*dv/tests/*"

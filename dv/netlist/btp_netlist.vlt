// =============================================================================
// btp_netlist.vlt : Verilator options of the gate-level build
// =============================================================================

`verilator_config

// Cell and macro internals are left out of the activity file. Power analysis
// needs the nets between cells only, and the internals would multiply its size.
tracing_off -file "*/stdcell/*"
tracing_off -file "*dv/macros/*"
tracing_off -file "*dv/tb/*"
tracing_off -file "*dv/model/*"

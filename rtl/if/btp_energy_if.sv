// =============================================================================
// btp_energy_if.sv : energy store write ports
// =============================================================================

interface btp_energy_if;
  import btp_pkg::*;

  logic                                   active;
  logic [SCHED_W-1:0]                     sched;
  logic [SLOT_W-1:0]                      slot;
  logic [ENERGY_PORTS-1:0]                we;
  logic [ENERGY_PORTS-1:0][CH_IDX_W-1:0]  channel;
  logic [ENERGY_PORTS-1:0][ENERGY_W-1:0]  energy;
  logic [ENERGY_PORTS-1:0]                sat;
  logic [ENERGY_PORTS-1:0]                warm;

  modport source(
    output active,
    output sched,
    output slot,
    output we,
    output channel,
    output energy,
    output sat,
    output warm
  );

  modport sink(
    input active,
    input sched,
    input slot,
    input we,
    input channel,
    input energy,
    input sat,
    input warm
  );
endinterface

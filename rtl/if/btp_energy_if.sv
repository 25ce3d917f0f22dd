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
  logic [ENERGY_PORTS-1:0][SPY_W-1:0]     spy_even;
  logic [ENERGY_PORTS-1:0][SPY_W-1:0]     spy_odd;
  logic [ENERGY_PORTS-1:0]                nonzero;

  modport source(
    output active,
    output sched,
    output slot,
    output we,
    output channel,
    output energy,
    output sat,
    output warm,
    output spy_even,
    output spy_odd,
    output nonzero
  );

  modport sink(
    input active,
    input sched,
    input slot,
    input we,
    input channel,
    input energy,
    input sat,
    input warm,
    input spy_even,
    input spy_odd,
    input nonzero
  );

  modport spy(
    input active,
    input sched,
    input we,
    input channel,
    input energy,
    input spy_even,
    input spy_odd,
    input nonzero
  );
endinterface

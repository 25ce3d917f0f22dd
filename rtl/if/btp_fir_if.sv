// =============================================================================
// btp_fir_if.sv : FIR engine results to peak and energy
// =============================================================================

interface btp_fir_if;
  import btp_pkg::*;

  logic                                  active;
  logic [SCHED_W-1:0]                    sched;
  logic                                  next_active;
  logic [SCHED_W-1:0]                    next_sched;
  logic [SLOT_W-1:0]                     slot;
  logic [NUM_ENGINES-1:0]                valid;
  logic [NUM_ENGINES-1:0][FIR_W-1:0]     value;
  logic [NUM_ENGINES-1:0]                sat;

  modport source(
    output active,
    output sched,
    output next_active,
    output next_sched,
    output slot,
    output valid,
    output value,
    output sat
  );

  modport sink(
    input active,
    input sched,
    input next_active,
    input next_sched,
    input slot,
    input valid,
    input value,
    input sat
  );
endinterface

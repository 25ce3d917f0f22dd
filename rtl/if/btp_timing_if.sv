// =============================================================================
// btp_timing_if.sv : crossing timer broadcast
// =============================================================================

interface btp_timing_if;
  import btp_pkg::*;

  logic                locked;
  logic [PHASE_W-1:0]  phase;
  logic [SLOT_W-1:0]   slot;
  logic                relock;
  logic                bank;
  logic [XING_W-1:0]   xing_num;

  // Lock and phase as they will read in the next cycle, for the port side
  logic                next_locked;
  logic [PHASE_W-1:0]  next_phase;

  modport control(
    output locked,
    output phase,
    output slot,
    output relock,
    output bank,
    output xing_num,
    output next_locked,
    output next_phase
  );

  modport unit(
    input locked,
    input phase,
    input slot,
    input relock,
    input bank,
    input xing_num,
    input next_locked,
    input next_phase
  );
endinterface

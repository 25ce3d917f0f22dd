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

  modport control(
    output locked,
    output phase,
    output slot,
    output relock,
    output bank
  );

  modport unit(
    input locked,
    input phase,
    input slot,
    input relock,
    input bank
  );
endinterface

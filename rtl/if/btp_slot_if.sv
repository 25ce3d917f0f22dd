// =============================================================================
// btp_slot_if.sv : raw slots from the readout to the framer
// =============================================================================

interface btp_slot_if;
  import btp_pkg::*;

  logic [SLOT_COUNT_W-1:0]                  ready_count;
  logic [NUM_LANES-1:0][RAW_SLOT_W-1:0]     data;
  logic [NUM_LANES-1:0]                     first;
  logic [NUM_LANES-1:0]                     last;
  logic                                     overflow;
  logic                                     take;
  logic [SLOT_COUNT_W-1:0]                  take_count;

  modport readout(
    output ready_count,
    output data,
    output first,
    output last,
    output overflow,
    input  take,
    input  take_count
  );

  modport framer(
    input  ready_count,
    input  data,
    input  first,
    input  last,
    input  overflow,
    output take,
    output take_count
  );
endinterface

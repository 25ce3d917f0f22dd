// =============================================================================
// btp_raw_if.sv : raw input beats from ingress to the history
// =============================================================================

interface btp_raw_if;
  import btp_pkg::*;

  logic                   valid;
  logic [BEAT_IDX_W-1:0]  beat;
  logic                   enabled;
  logic [BEAT_W-1:0]      data;

  modport source(
    output valid,
    output beat,
    output enabled,
    output data
  );

  modport sink(
    input valid,
    input beat,
    input enabled,
    input data
  );
endinterface

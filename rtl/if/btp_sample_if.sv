// =============================================================================
// btp_sample_if.sv : delayed samples from ingress to the FIR array
// =============================================================================

interface btp_sample_if;
  import btp_pkg::*;

  logic                                               valid;
  logic [BEAT_IDX_W-1:0]                              beat;
  logic [CH_PER_BEAT-1:0]                             ch_valid;
  logic [CH_PER_BEAT-1:0][HALVES-1:0][SAMPLE_W-1:0]   sample;
  logic [CH_PER_BEAT-1:0][HALVES-1:0]                 sat;

  modport source(
    output valid,
    output beat,
    output ch_valid,
    output sample,
    output sat
  );

  modport sink(
    input valid,
    input beat,
    input ch_valid,
    input sample,
    input sat
  );
endinterface

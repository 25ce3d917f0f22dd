// =============================================================================
// btp_pnr_ingress.sv : flat-port layout wrapper of the ingress
// =============================================================================

module btp_pnr_ingress
  import btp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [BEAT_W-1:0] adc_data,
    input logic              adc_valid,

    input logic               timing_locked,
    input logic [PHASE_W-1:0] timing_phase,
    input logic [ SLOT_W-1:0] timing_slot,
    input logic               timing_relock,
    input logic               timing_bank,
    input logic [ XING_W-1:0] timing_xing_num,

    input logic [NUM_CHANNELS-1:0]                 cfg_mask,
    input logic [NUM_CHANNELS-1:0][PEDESTAL_W-1:0] cfg_pedestal,
    input logic [NUM_CHANNELS-1:0]                 cfg_phase_sel,
    input logic [NUM_CHANNELS-1:0][   DELAY_W-1:0] cfg_delay,

    output logic                                             samples_valid,
    output logic [ BEAT_IDX_W-1:0]                           samples_beat,
    output logic [CH_PER_BEAT-1:0]                           samples_ch_valid,
    output logic [CH_PER_BEAT-1:0][HALVES-1:0][SAMPLE_W-1:0] samples_sample,
    output logic [CH_PER_BEAT-1:0][HALVES-1:0]               samples_sat,

    output logic                  raw_valid,
    output logic [BEAT_IDX_W-1:0] raw_beat,
    output logic                  raw_enabled,
    output logic [    BEAT_W-1:0] raw_data
);

  btp_timing_if timing ();
  btp_cfg_if cfg ();
  btp_sample_if samples ();
  btp_raw_if raw ();

  // ---------------------------------------------------------------------------
  // Interface fields and ports
  // ---------------------------------------------------------------------------
  assign timing.locked    = timing_locked;
  assign timing.phase     = timing_phase;
  assign timing.slot      = timing_slot;
  assign timing.relock    = timing_relock;
  assign timing.bank      = timing_bank;
  assign timing.xing_num  = timing_xing_num;

  assign cfg.mask         = cfg_mask;
  assign cfg.pedestal     = cfg_pedestal;
  assign cfg.phase_sel    = cfg_phase_sel;
  assign cfg.delay        = cfg_delay;

  assign samples_valid    = samples.valid;
  assign samples_beat     = samples.beat;
  assign samples_ch_valid = samples.ch_valid;
  assign samples_sample   = samples.sample;
  assign samples_sat      = samples.sat;

  assign raw_valid        = raw.valid;
  assign raw_beat         = raw.beat;
  assign raw_enabled      = raw.enabled;
  assign raw_data         = raw.data;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  btp_ingress u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_data (adc_data),
      .adc_valid(adc_valid),
      .timing   (timing.unit),
      .cfg      (cfg.ingress),
      .samples  (samples.source),
      .raw      (raw.source)
  );

endmodule
